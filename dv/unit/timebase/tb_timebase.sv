`timescale 1ns / 1ps

module tb_timebase;
  import csh_pkg::*;

  localparam int unsigned Watchdog = 400000;
  localparam real Period = 1.746;

  // register offsets inside the window
  localparam logic [19:0] IndexLo = 20'h01000;
  localparam logic [19:0] IndexHi = 20'h01004;
  localparam logic [19:0] Ctrl = 20'h01008;
  localparam logic [19:0] PresetLo = 20'h0100C;
  localparam logic [19:0] PresetHi = 20'h01010;
  localparam logic [19:0] EpochFirstLo = 20'h01014;
  localparam logic [19:0] EpochFirstHi = 20'h01018;
  localparam logic [19:0] EpochPeriod = 20'h0101C;
  localparam logic [19:0] EpochCount = 20'h01020;
  localparam logic [19:0] PpsFirstLo = 20'h01024;
  localparam logic [19:0] PpsFirstHi = 20'h01028;
  localparam logic [19:0] PpsSlot = 20'h0102C;
  localparam logic [19:0] PpsPeriod = 20'h01030;
  localparam logic [19:0] PpsWidth = 20'h01034;
  localparam logic [19:0] EventStatus = 20'h01038;
  localparam logic [19:0] EventLo = 20'h0103C;
  localparam logic [19:0] EventHi = 20'h01040;

  localparam int unsigned MarkLatency = 2;

  logic        clk;
  logic        rst_n;
  reg_req_t    req;
  reg_rsp_t    rsp;
  round_t      round;
  logic [31:0] epoch_count;
  logic        event_mark;
  logic        pps;
  logic        irq_pps;
  logic        irq_mark;
  logic        irq_overflow;

  csh_timebase dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .reg_req_i            (req),
    .reg_rsp_o            (rsp),
    .round_o              (round),
    .epoch_count_o        (epoch_count),
    .event_mark_i         (event_mark),
    .pps_o                (pps),
    .irq_pps_o            (irq_pps),
    .irq_event_mark_o     (irq_mark),
    .irq_event_overflow_o (irq_overflow)
  );

  initial clk = 1'b0;
  always #(Period / 2) clk = ~clk;

  int unsigned passed;
  int unsigned failed;
  longint      cycle;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // reference time: index and slot of the cycle that ends at the next edge
  longint unsigned m_index;
  int unsigned     m_slot;
  longint unsigned m_cycles;
  longint unsigned preset_value;
  longint          preset_round;
  longint unsigned m_round;
  int unsigned     round_errors;

  // epoch and pps references, written by the stimulus
  bit              ref_epoch_on;
  longint unsigned ref_epoch_first;
  longint unsigned ref_epoch_period;
  longint unsigned ref_epoch_base;
  longint unsigned last_epoch_number;
  bit              ref_pps_on;
  longint unsigned ref_pps_first;
  longint unsigned ref_pps_period;
  int unsigned     ref_pps_slot;
  longint unsigned ref_pps_width;
  longint          last_rise;
  int unsigned     epoch_rounds_seen;
  int unsigned     epoch_errors;
  int unsigned     pps_rises_seen;
  int unsigned     pps_errors;

  function automatic bit on_grid(longint unsigned index, longint unsigned first,
                                 longint unsigned period);
    longint unsigned distance;
    distance = (index - first) & 48'hFFFF_FFFF_FFFF;
    if (distance >= 48'h8000_0000_0000) return 1'b0;
    return distance % period == 0;
  endfunction

  function automatic longint unsigned expected_epoch_number(longint unsigned index);
    return ref_epoch_base + ((index - ref_epoch_first) & 48'hFFFF_FFFF_FFFF) / ref_epoch_period;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_index  = 0;
      m_slot   = 0;
      m_round  = 0;
      m_cycles = 0;
      last_rise = -1000000;
    end else begin
      bit exp_epoch;
      bit exp_rise;
      bit exp_pps;
      if (round.index != 48'(m_index) || round.slot != 4'(m_slot) || round.start != (m_slot == 0)) begin
        round_errors++;
        if (round_errors < 10) begin
          $error("cycle %0d: round %0d slot %0d start %0b, expected %0d slot %0d", m_cycles,
                 round.index, round.slot, round.start, m_index, m_slot);
        end
      end

      exp_epoch = ref_epoch_on && on_grid(m_index, ref_epoch_first, ref_epoch_period);
      if (round.meas_epoch != exp_epoch) begin
        epoch_errors++;
        if (epoch_errors < 10) begin
          $error("round %0d slot %0d: meas_epoch %0b, expected %0b", m_index, m_slot,
                 round.meas_epoch, exp_epoch);
        end
      end
      if (exp_epoch && epoch_count != 32'(expected_epoch_number(m_index))) begin
        epoch_errors++;
        if (epoch_errors < 10) begin
          $error("round %0d: epoch_count %0d, expected %0d", m_index, epoch_count,
                 expected_epoch_number(m_index));
        end
      end
      if (exp_epoch && m_slot == 0) begin
        epoch_rounds_seen++;
        last_epoch_number = expected_epoch_number(m_index);
      end

      exp_rise = ref_pps_on && m_slot == ref_pps_slot &&
          on_grid(m_index, ref_pps_first, ref_pps_period);
      if (exp_rise) begin
        last_rise = longint'(m_cycles);
        pps_rises_seen++;
      end
      exp_pps = longint'(m_cycles) - last_rise < longint'(ref_pps_width);
      if (pps != exp_pps || irq_pps != exp_rise) begin
        pps_errors++;
        if (pps_errors < 10) begin
          $error("round %0d slot %0d: pps %0b irq %0b, expected %0b %0b", m_index, m_slot, pps,
                 irq_pps, exp_pps, exp_rise);
        end
      end

      // next cycle
      m_cycles++;
      if (m_slot == 13) begin
        m_slot = 0;
        m_round++;
        if (longint'(m_round) == preset_round) begin
          m_index = preset_value;
        end else begin
          m_index = (m_index + 1) & 48'hFFFF_FFFF_FFFF;
        end
      end else begin
        m_slot++;
      end
    end
  end

  // register port
  task automatic reg_access(input bit write, input logic [19:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] rdata,
                            output logic err, output int unsigned slot_at_request,
                            output longint unsigned round_at_request);
    @(negedge clk);
    req.valid = 1'b1;
    req.write = write;
    req.addr  = addr;
    req.wdata = data;
    req.wstrb = strobe;
    slot_at_request = m_slot;
    round_at_request = m_round;
    do @(posedge clk); while (!rsp.ready);
    rdata = rsp.rdata;
    err   = rsp.err;
    @(negedge clk);
    req = '0;
  endtask

  task automatic write_reg(logic [19:0] addr, logic [31:0] data, bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic        err;
    int unsigned slot;
    longint unsigned at;
    reg_access(1'b1, addr, data, 4'hF, rdata, err, slot, at);
    check(err == expect_err, $sformatf("write %05h: err %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic read_reg(logic [19:0] addr, output logic [31:0] value, input bit expect_err = 1'b0);
    logic        err;
    int unsigned slot;
    longint unsigned at;
    reg_access(1'b0, addr, '0, 4'h0, value, err, slot, at);
    check(err == expect_err, $sformatf("read %05h: err %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic expect_reg(logic [19:0] addr, logic [31:0] value, string what);
    logic [31:0] got;
    read_reg(addr, got);
    check(got == value, $sformatf("%s: read %08h, expected %08h", what, got, value));
  endtask

  task automatic wait_rounds(int unsigned rounds);
    repeat (rounds * 14) @(posedge clk);
  endtask

  // preset, with the round it lands on taken from the slot of the request
  task automatic preset_to(longint unsigned value);
    logic [31:0] rdata;
    logic        err;
    int unsigned slot;
    longint unsigned at;
    write_reg(PresetLo, value[31:0]);
    write_reg(PresetHi, {16'h0, value[47:32]});
    reg_access(1'b1, Ctrl, {29'h0, 1'b1, 1'(ref_pps_on), 1'(ref_epoch_on)}, 4'hF, rdata, err,
               slot, at);
    check(!err, "preset write");
    preset_value = value;
    preset_round = longint'(at) + (slot <= 11 ? 1 : 2);
  endtask

  // control write whose reference takes effect with the next round
  task automatic set_ctrl(bit epoch_on, bit pps_on);
    while (m_slot != 1) @(negedge clk);
    write_reg(Ctrl, {30'h0, pps_on, epoch_on});
    while (m_slot != 0) @(negedge clk);
    ref_epoch_on = epoch_on;
    ref_pps_on   = pps_on;
  endtask

  // write whose request is presented to the unit in the given round and slot
  task automatic write_in_slot(logic [19:0] addr, logic [31:0] data, longint unsigned index,
                               int unsigned slot);
    logic [31:0] rdata;
    logic err;
    int unsigned slot_seen;
    longint unsigned round_seen;
    longint unsigned before_index;
    int unsigned before_slot;
    before_index = slot == 0 ? index - 1 : index;
    before_slot = slot == 0 ? 13 : slot - 1;
    while (m_index != before_index || m_slot != before_slot) @(negedge clk);
    reg_access(1'b1, addr, data, 4'hF, rdata, err, slot_seen, round_seen);
    check(!err && slot_seen == slot, $sformatf("write of %05h presented in slot %0d, wanted %0d",
                                               addr, slot_seen, slot));
  endtask

  task automatic read_index(output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(IndexLo, low);
    read_reg(IndexHi, high);
    value = {high[15:0], low};
  endtask

  // event marks, raised in the middle of a cycle
  typedef struct {
    longint unsigned index;
    int unsigned     slot;
  } stamp_t;

  stamp_t expected_marks[$];
  int unsigned irq_mark_count;
  int unsigned irq_overflow_count;

  // every mark's interrupt, stored or lost, pulses in the cycle after its stamp
  stamp_t irq_expected[$];

  always @(posedge clk) begin
    if (rst_n) begin
      irq_mark_count += irq_mark;
      irq_overflow_count += irq_overflow;
      if (irq_mark || irq_overflow) begin
        stamp_t want;
        check(!(irq_mark && irq_overflow), "mark and overflow interrupts in one cycle");
        if (irq_expected.size() == 0) begin
          check(1'b0, "mark interrupt without a mark");
        end else begin
          want = irq_expected.pop_front();
          check(round.index == want.index && round.slot == want.slot, $sformatf(
                "mark interrupt in %012h/%0d, expected the cycle after the stamp, %012h/%0d",
                round.index, round.slot, want.index, want.slot));
        end
      end
    end
  end

  function automatic stamp_t later(longint unsigned index, int unsigned slot, int unsigned cycles);
    stamp_t s;
    s.index = index;
    s.slot  = slot + cycles;
    while (s.slot >= 14) begin
      s.slot -= 14;
      s.index = (s.index + 1) & 48'hFFFF_FFFF_FFFF;
    end
    return s;
  endfunction

  task automatic pulse_mark(real offset);
    stamp_t stamp;
    @(posedge clk);
    #(offset);
    stamp = later(m_index, m_slot, MarkLatency);
    irq_expected.push_back(later(stamp.index, stamp.slot, 1));
    event_mark = 1'b1;
    repeat (3) @(posedge clk);
    #(offset);
    event_mark = 1'b0;
    repeat (3) @(posedge clk);
    expected_marks.push_back(stamp);
  endtask

  task automatic read_mark(output bit valid, output longint unsigned index,
                           output int unsigned slot);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(EventLo, low);
    read_reg(EventHi, high);
    valid = high[31];
    index = {high[15:0], low};
    slot  = high[19:16];
  endtask

  initial begin
    logic [31:0] value;
    longint unsigned index;
    longint unsigned first;
    bit valid;
    int unsigned slot;
    int unsigned marks_before;
    longint unsigned carry_starts[5];
    int unsigned pps_slots[3];
    longint unsigned pps_widths[3];

    carry_starts = '{48'h0000_0000_FFFD, 48'h0000_00FF_FFFC, 48'h0000_FFFF_FFFD,
                     48'h7FFF_FFFF_FFFC, 48'hFFFF_FFFF_FFFD};
    pps_slots = '{0, 13, 6};
    pps_widths = '{1, 40, 9};

    passed = 0;
    failed = 0;
    cycle = 0;
    round_errors = 0;
    epoch_errors = 0;
    pps_errors = 0;
    epoch_rounds_seen = 0;
    pps_rises_seen = 0;
    irq_mark_count = 0;
    irq_overflow_count = 0;
    preset_round = -1;
    ref_epoch_on = 1'b0;
    ref_pps_on = 1'b0;
    ref_pps_width = 0;
    ref_epoch_period = 2;
    ref_epoch_base = 0;
    last_epoch_number = 0;
    ref_pps_period = 2;
    last_rise = -1000000;
    req = '0;
    event_mark = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // reset values, and a register access in the first cycle after reset
    expect_reg(Ctrl, 32'h0, "CTRL reset");
    expect_reg(EpochPeriod, 32'd4_092_000, "EPOCH_PERIOD reset");
    expect_reg(PpsPeriod, 32'd40_920_000, "PPS_PERIOD reset");
    expect_reg(PpsWidth, 32'd57_288_000, "PPS_WIDTH reset");
    expect_reg(EventStatus, 32'h0, "EVENT_STATUS reset");

    // illegal accesses
    write_reg(IndexLo, 32'h1, 1'b1);
    write_reg(EpochCount, 32'h1, 1'b1);
    write_reg(20'h01044, 32'h1, 1'b1);
    read_reg(20'h01002, value, 1'b1);
    read_reg(20'h01FFC, value, 1'b1);

    // byte strobes on a read-write register
    begin
      logic [31:0] rdata;
      logic err;
      longint unsigned at;
      reg_access(1'b1, PpsWidth, 32'hAABBCCDD, 4'b0101, rdata, err, slot, at);
      check(!err, "strobed write");
      expect_reg(PpsWidth, {8'h03, 8'hBB, 8'h25, 8'hDD}, "PPS_WIDTH after strobed write");
    end

    // index read, low word latches the high word
    wait_rounds(3);
    read_index(index);
    check(index >= 3 && index < 10, $sformatf("index %0d after a few rounds", index));

    // carries across 2^16, 2^24, 2^32, 2^47 and the 48-bit wrap
    for (int k = 0; k < 5; k++) begin
      longint unsigned start;
      start = carry_starts[k];
      preset_to(start);
      wait_rounds(8);
      read_index(index);
      check(((index - start) & 48'hFFFF_FFFF_FFFF) >= 5 &&
            ((index - start) & 48'hFFFF_FFFF_FFFF) <= 9,
            $sformatf("index %012h after preset to %012h", index, start));
    end

    // presets requested in every slot land on the documented round
    for (int s = 0; s < 14; s++) begin
      while (m_slot != (s + 13) % 14) @(negedge clk);
      preset_to(48'h0000_0100_0000 + s * 1000);
      wait_rounds(2);
    end

    // epochs near the 2^47 carry, period 3
    preset_to(48'h7FFF_FFFF_FF00);
    wait_rounds(3);
    first = 48'h7FFF_FFFF_FF20;
    write_reg(EpochFirstLo, first[31:0]);
    write_reg(EpochFirstHi, {16'h0, first[47:32]});
    write_reg(EpochPeriod, 32'd3);
    ref_epoch_first = first;
    ref_epoch_period = 3;
    set_ctrl(1'b1, 1'b0);
    wait_rounds(400);
    while (m_slot != 1) @(negedge clk);
    index = m_index;
    expect_reg(EpochCount, 32'(expected_epoch_number(index)), "EPOCH_COUNT");
    check(epoch_rounds_seen > 100, $sformatf("%0d epoch rounds seen", epoch_rounds_seen));

    // stop, then period 1 acts as 2
    set_ctrl(1'b0, 1'b0);
    wait_rounds(2);
    first = m_index + 20;
    write_reg(EpochFirstLo, first[31:0]);
    write_reg(EpochFirstHi, {16'h0, first[47:32]});
    write_reg(EpochPeriod, 32'd1);
    ref_epoch_first = first;
    ref_epoch_period = 2;
    set_ctrl(1'b1, 1'b0);
    wait_rounds(100);

    // longer period
    set_ctrl(1'b0, 1'b0);
    wait_rounds(2);
    first = m_index + 7;
    write_reg(EpochFirstLo, first[31:0]);
    write_reg(EpochFirstHi, {16'h0, first[47:32]});
    write_reg(EpochPeriod, 32'd41);
    ref_epoch_first = first;
    ref_epoch_period = 41;
    set_ctrl(1'b1, 1'b0);
    wait_rounds(300);

    // A restart numbers its epochs from 0 and leaves EPOCH_COUNT until its first epoch. A period
    // write that acts in slot 13 of the round before an epoch sets the period from that epoch,
    // and one that acts in slot 0 of the epoch round the period after the next epoch.
    set_ctrl(1'b0, 1'b0);
    wait_rounds(2);
    first = m_index + 10;
    write_reg(EpochFirstLo, first[31:0]);
    write_reg(EpochFirstHi, {16'h0, first[47:32]});
    write_reg(EpochPeriod, 32'd5);
    check(last_epoch_number > 2, "epochs numbered before the restart");
    set_ctrl(1'b1, 1'b0);
    ref_epoch_first = first;
    ref_epoch_period = 5;
    ref_epoch_base = 0;
    expect_reg(EpochCount, 32'(last_epoch_number), "EPOCH_COUNT before the first epoch of a restart");
    first = first + 10;
    write_in_slot(EpochPeriod, 32'd7, first - 1, 12);
    ref_epoch_first = first;
    ref_epoch_period = 7;
    ref_epoch_base = 2;
    first = first + 21;
    write_in_slot(EpochPeriod, 32'd4, first - 1, 13);
    while (m_index != first + 1) @(negedge clk);
    ref_epoch_first = first + 7;
    ref_epoch_period = 4;
    ref_epoch_base = 6;
    wait_rounds(40);

    // 1pps in slots 0, 13 and 6, widths of 1 cycle, several rounds and a part of a round
    for (int k = 0; k < 3; k++) begin
      int unsigned pps_slot;
      longint unsigned pps_width;
      pps_slot = pps_slots[k];
      pps_width = pps_widths[k];
      set_ctrl(1'b1, 1'b0);
      wait_rounds(3);
      first = m_index + 6;
      write_reg(PpsFirstLo, first[31:0]);
      write_reg(PpsFirstHi, {16'h0, first[47:32]});
      write_reg(PpsSlot, pps_slot);
      write_reg(PpsPeriod, 32'd17);
      write_reg(PpsWidth, 32'(pps_width));
      ref_pps_first = first;
      ref_pps_period = 17;
      ref_pps_slot = pps_slot;
      ref_pps_width = pps_width;
      set_ctrl(1'b1, 1'b1);
      wait_rounds(200);
    end
    check(pps_rises_seen > 30, $sformatf("%0d pps rises seen", pps_rises_seen));

    // the same for PPS_PERIOD, with the edge in slot 6
    first = ref_pps_first;
    while (first < m_index + 3) first = first + 17;
    write_in_slot(PpsPeriod, 32'd11, first - 1, 12);
    ref_pps_first = first;
    ref_pps_period = 11;
    first = first + 33;
    write_in_slot(PpsPeriod, 32'd5, first - 1, 13);
    while (m_index != first + 1) @(negedge clk);
    ref_pps_first = first + 11;
    ref_pps_period = 5;
    wait_rounds(40);
    set_ctrl(1'b1, 1'b0);
    wait_rounds(5);

    // event marks: four stored and read back in order
    for (int k = 0; k < 4; k++) begin
      pulse_mark(0.2 + 0.3 * k);
      repeat (k * 5) @(posedge clk);
    end
    expect_reg(EventStatus, 32'h4, "EVENT_STATUS with four marks");
    for (int k = 0; k < 4; k++) begin
      stamp_t exp;
      exp = expected_marks.pop_front();
      read_mark(valid, index, slot);
      check(valid && index == exp.index && slot == exp.slot,
            $sformatf("mark %0d: %0b %012h/%0d, expected %012h/%0d", k, valid, index, slot,
                      exp.index, exp.slot));
    end
    read_mark(valid, index, slot);
    check(!valid, "read of an empty mark queue is flagged empty");
    check(irq_mark_count == 4, $sformatf("%0d mark interrupts for 4 marks", irq_mark_count));

    // six marks into a queue of four: two lost and flagged
    for (int k = 0; k < 6; k++) begin
      pulse_mark(0.5);
    end
    expect_reg(EventStatus, 32'h104, "EVENT_STATUS after overflow");
    check(irq_mark_count == 8 && irq_overflow_count == 2,
          $sformatf("%0d mark and %0d overflow interrupts", irq_mark_count, irq_overflow_count));
    for (int k = 0; k < 4; k++) begin
      stamp_t exp;
      exp = expected_marks.pop_front();
      read_mark(valid, index, slot);
      check(valid && index == exp.index && slot == exp.slot,
            $sformatf("mark %0d after overflow: %012h/%0d, expected %012h/%0d", k, index, slot,
                      exp.index, exp.slot));
    end
    expected_marks.delete();
    write_reg(EventStatus, 32'h100);
    expect_reg(EventStatus, 32'h0, "EVENT_STATUS after clear");

    // mark across a round boundary: raised in slot 12 and 13
    for (int s = 12; s < 14; s++) begin
      stamp_t exp;
      while (m_slot != s - 1) @(negedge clk);
      pulse_mark(0.4);
      exp = expected_marks.pop_front();
      read_mark(valid, index, slot);
      check(valid && index == exp.index && slot == exp.slot,
            $sformatf("mark from slot %0d: %012h/%0d, expected %012h/%0d", s, index, slot,
                      exp.index, exp.slot));
    end

    // core reset in mid traffic, then an access in the first cycle after it
    marks_before = irq_mark_count;
    @(negedge clk);
    #0.3;
    rst_n = 1'b0;
    ref_epoch_on = 1'b0;
    preset_round = -1;
    #0.1;
    check(round.index == 0 && round.slot == 0 && round.start && !pps && !round.meas_epoch,
          "outputs at reset values during reset");
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    expect_reg(Ctrl, 32'h0, "CTRL after reset");
    expect_reg(EventStatus, 32'h0, "EVENT_STATUS after reset");
    wait_rounds(4);
    read_index(index);
    check(index >= 4 && index <= 5, $sformatf("index %0d four rounds after reset", index));

    check(irq_expected.size() == 0, $sformatf("%0d marks without their interrupt",
                                              irq_expected.size()));
    check(round_errors == 0, $sformatf("%0d round mismatches", round_errors));
    check(epoch_errors == 0, $sformatf("%0d epoch mismatches", epoch_errors));
    check(pps_errors == 0, $sformatf("%0d pps mismatches", pps_errors));
    $display("%0d epoch rounds and %0d pps rises compared", epoch_rounds_seen, pps_rises_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
