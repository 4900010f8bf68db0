module tb_pps_event;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;

  localparam logic [19:0] TbCtrl = 20'(CSH_TB_CTRL);
  localparam logic [19:0] PpsFirstLo = 20'(CSH_TB_PPS_FIRST_LO);
  localparam logic [19:0] PpsFirstHi = 20'(CSH_TB_PPS_FIRST_HI);
  localparam logic [19:0] PpsSlot = 20'(CSH_TB_PPS_SLOT);
  localparam logic [19:0] PpsPeriod = 20'(CSH_TB_PPS_PERIOD);
  localparam logic [19:0] PpsWidth = 20'(CSH_TB_PPS_WIDTH);
  localparam logic [19:0] EventStatus = 20'(CSH_TB_EVENT_STATUS);
  localparam logic [19:0] EventLo = 20'(CSH_TB_EVENT_LO);
  localparam logic [19:0] EventHi = 20'(CSH_TB_EVENT_HI);

  localparam int IrqPps = 10;
  localparam int IrqEventMark = 11;
  localparam int IrqEventOverflow = 13;

  typedef struct {
    longint rise;
    longint fall;
  } pulse_t;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  pulse_t seen[$];
  bit     pps_known;
  longint marks[$];

  // every high interval of pps_o, in core cycles of the testbench count
  initial begin
    logic last;
    last = 1'b0;
    pps_known = 1'b1;
    forever begin
      @(posedge u_harness.clk);
      if (!core_up) continue;
      if ($isunknown(u_harness.misc.pps)) pps_known = 1'b0;
      if (u_harness.misc.pps === 1'b1 && last !== 1'b1) begin
        pulse_t p;
        p.rise = cycle;
        p.fall = -1;
        seen.push_back(p);
      end
      if (u_harness.misc.pps !== 1'b1 && last === 1'b1) seen[$].fall = cycle;
      last = u_harness.misc.pps;
    end
  end

  function automatic longint slot_cycle(longint r, int slot);
    return cycle_of_round(r) + longint'(slot);
  endfunction

  task automatic irq_expect(int source, bit expected, string when);
    logic [31:0] value;
    env.host.read_ok(csh_regs::irq_pending(), value);
    check(value[source] == expected, $sformatf("IRQ_PENDING bit %0d is %0d %s", source, value[source],
                                                when));
    env.host.write_ok(csh_regs::irq_pending(), 32'd1 << source);
  endtask

  // one 1PPS schedule, compared with the rises and falls that the time base
  // chapter gives for it up to the write that stops it
  task automatic pps_case(int slot, int width, int period, int pulses);
    longint first;
    longint step;
    longint high;
    longint expected_rise[$];
    longint stop_cycle;
    logic [1:0] resp;
    pulse_t got[$];
    pulse_t want[$];
    int from;

    first = round_now() + 80;
    env.host.write_ok(PpsSlot, 32'(slot));
    env.host.write_ok(PpsPeriod, 32'(period));
    env.host.write_ok(PpsWidth, 32'(width));
    env.host.write_ok(PpsFirstLo, first[31:0]);
    env.host.write_ok(PpsFirstHi, {16'd0, first[47:32]});
    from = seen.size();
    env.host.write_ok(TbCtrl, 32'h2);

    step = (period < 2) ? 2 : period;
    high = (width == 0) ? 1 : width;
    for (int k = 0; k < pulses; k++) begin
      if (slot <= 13) expected_rise.push_back(slot_cycle(first + k * step, slot));
    end

    // stop a few cycles after the last expected rise, well before the next one
    env.wait_round(first + (pulses - 1) * step);
    while (cycle < slot_cycle(first + (pulses - 1) * step, 0) + 14 + 2) @(posedge u_harness.clk);
    env.host.write(TbCtrl, 32'h0, resp, 4'hF, 1'b1);
    check(resp == RESP_OKAY, "1PPS stop write refused");
    stop_cycle = env.host.last_hs_cycle;
    env.wait_cycles(int'(high) + 14 * int'(step) * 3 + 40);

    // expected high intervals, a rise while high restarting the width
    foreach (expected_rise[k]) begin
      if (want.size() > 0 && expected_rise[k] < want[$].fall) begin
        want[$].fall = expected_rise[k] + high;
      end else begin
        pulse_t p;
        p.rise = expected_rise[k];
        p.fall = expected_rise[k] + high;
        want.push_back(p);
      end
    end
    for (int k = from; k < seen.size(); k++) got.push_back(seen[k]);

    check(got.size() == want.size(),
          $sformatf("1PPS slot %0d width %0d period %0d: %0d pulses, expected %0d", slot, width, period,
                    got.size(), want.size()));
    foreach (want[k]) begin
      if (k >= got.size()) break;
      check(got[k].rise == want[k].rise && got[k].fall == want[k].fall,
            $sformatf("1PPS slot %0d width %0d period %0d: pulse %0d at cycles %0d to %0d, expected %0d to %0d",
                      slot, width, period, k, got[k].rise, got[k].fall, want[k].rise, want[k].fall));
    end
    $display("1PPS slot %0d width %0d period %0d: %0d pulses compared, stop written at cycle %0d", slot,
             width, period, want.size(), stop_cycle);
  endtask

  // an event mark that rises in the middle of the cycle two before the stamp
  task automatic event_mark(longint stamp_cycle);
    while (cycle < stamp_cycle - 3) @(posedge u_harness.clk);
    #(CORE_PERIOD_NS / 2.0);
    check(cycle == stamp_cycle - 2, "event mark missed its cycle");
    u_harness.misc.event_mark = 1'b1;
    repeat (3) @(posedge u_harness.clk);
    #(CORE_PERIOD_NS / 3.0);
    u_harness.misc.event_mark = 1'b0;
    repeat (3) @(posedge u_harness.clk);
    marks.push_back(stamp_cycle);
  endtask

  task automatic read_mark(longint expected_cycle, bit expect_valid);
    logic [31:0] low;
    logic [31:0] high;
    longint index;
    int slot;
    longint expected_index;
    int expected_slot;
    env.host.read_ok(EventLo, low);
    env.host.read_ok(EventHi, high);
    check(high[31] == expect_valid, $sformatf("event mark VALID %0d, expected %0d", high[31],
                                              expect_valid));
    if (!expect_valid) return;
    index = {16'd0, high[15:0], low};
    slot = int'(high[19:16]);
    expected_index = (expected_cycle - round0_cycle) / 14;
    expected_slot = int'((expected_cycle - round0_cycle) % 14);
    check(index == expected_index && slot == expected_slot,
          $sformatf("event mark stamped %0d slot %0d, expected %0d slot %0d", index, slot,
                    expected_index, expected_slot));
  endtask

  task automatic marks_in_slots(int slots[$], ref longint stamps[$]);
    longint r;
    stamps.delete();
    r = round_now() + 4;
    foreach (slots[k]) begin
      stamps.push_back(slot_cycle(r, slots[k]));
      event_mark(stamps[$]);
      r = round_now() + 2;
    end
  endtask

  initial begin
    logic [31:0] value;
    longint stamps[$];
    int first_pulses;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.watchdog_limit = 64'd2_000_000;

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.host.write_ok(csh_regs::irq_enable(), 32'h3FFF);

    // 1PPS: slots at both ends of a round, widths of 0 (acting as 1) to past the period,
    // periods of 1 and 2 (both acting as 2) and a restart while high
    pps_case(5, 40, 300, 4);
    irq_expect(IrqPps, 1'b1, "after 1PPS edges");
    pps_case(13, 1, 1, 8);
    pps_case(0, 0, 2, 6);
    pps_case(7, 100, 6, 5);
    pps_case(12, 14, 3, 5);
    irq_expect(IrqPps, 1'b1, "after 1PPS edges");
    first_pulses = seen.size();
    pps_case(14, 5, 2, 6);
    check(seen.size() == first_pulses, "1PPS fired in slot 14");
    irq_expect(IrqPps, 1'b0, "with the 1PPS slot at 14");
    check(pps_known, "pps_o unknown after reset");

    // event marks: four into the queue, two lost, then the queue drained
    marks_in_slots('{2, 0, 1, 13}, stamps);
    env.host.read_ok(EventStatus, value);
    check(value[3:0] == 4 && !value[8], $sformatf("EVENT_STATUS %h with four marks", value));
    marks_in_slots('{6, 9}, stamps);
    env.host.read_ok(EventStatus, value);
    check(value[3:0] == 4 && value[8], $sformatf("EVENT_STATUS %h after two lost marks", value));
    irq_expect(IrqEventOverflow, 1'b1, "after lost marks");
    for (int k = 0; k < 4; k++) read_mark(marks[k], 1'b1);
    read_mark(0, 1'b0);
    env.host.write_ok(EventStatus, 32'h100);
    env.host.read_ok(EventStatus, value);
    check(value[3:0] == 0 && !value[8], $sformatf("EVENT_STATUS %h after OVERFLOW was cleared", value));
    irq_expect(IrqEventMark, 1'b1, "after event marks");

    // marks at the round boundary, read one by one
    marks.delete();
    marks_in_slots('{0}, stamps);
    read_mark(marks[0], 1'b1);
    marks_in_slots('{1}, stamps);
    read_mark(marks[1], 1'b1);
    marks_in_slots('{13}, stamps);
    read_mark(marks[2], 1'b1);
    env.host.read_ok(EventStatus, value);
    check(value[3:0] == 0 && !value[8], $sformatf("EVENT_STATUS %h at the end", value));
    irq_expect(IrqEventOverflow, 1'b0, "without lost marks");

    finish_test();
    $finish;
  end
endmodule
