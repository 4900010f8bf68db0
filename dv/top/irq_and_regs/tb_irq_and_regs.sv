module tb_irq_and_regs;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_regs_pkg::*;

  localparam int Channels = 28;
  localparam int RandomIrqWrites = 200;
  localparam int Sources = 16;
  localparam logic [Sources-1:0] AllSources = 16'hFFFF;

  typedef struct {
    logic [19:0] addr;
    logic [31:0] value;
  } reg_value_t;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  logic [Sources-1:0] pending;
  logic [Sources-1:0] enable;

  function automatic int group_of(int source);
    if (source <= 1) return 0;
    if (source <= 3) return 1;
    if (source == 4 || source == 14) return 2;
    if (source <= 9) return 3;
    return 4;
  endfunction

  function automatic logic [4:0] groups(logic [Sources-1:0] active);
    logic [4:0] g;
    g = '0;
    for (int s = 0; s < Sources; s++) if (active[s]) g[group_of(s)] = 1'b1;
    return g;
  endfunction

  // interrupt registers and pins against the testbench's own pending and enable bits
  task automatic check_irq(string what);
    env.wait_cycles(4);
    check(u_harness.misc.irq === groups(pending & enable),
          $sformatf("%s: irq_o %b, expected %b", what, u_harness.misc.irq, groups(pending & enable)));
    env.read_value(csh_regs::irq_pending(), 32'(pending), '1, {what, ", IRQ_PENDING"});
    env.read_value(csh_regs::irq_enable(), 32'(enable), '1, {what, ", IRQ_ENABLE"});
    env.read_value(20'(CSH_IRQ_STATUS), 32'(pending & enable), '1, {what, ", IRQ_STATUS"});
    env.read_value(20'(CSH_IRQ_OUT), 32'(groups(pending & enable)), '1, {what, ", IRQ_OUT"});
  endtask

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int k = 0; k < 4; k++) mask[8*k +: 8] = {8{strb[k]}};
    return mask;
  endfunction

  task automatic decode_errors();
    logic [19:0] unmapped[$];
    logic [31:0] data;
    // the mitigation, acquisition and code RAM windows are mapped, so none is listed here
    unmapped = '{20'h02200, 20'h02204, 20'h022FC, 20'h02300, 20'h02FFC, 20'h02801,
                 20'h09000, 20'h0C000, 20'h0FFFC, 20'h11C00, 20'h11CFC, 20'h17F00, 20'h1FFFC,
                 20'h23800, 20'h239FC, 20'h2EFFC, 20'h2E001, 20'h30000, 20'h3FFFC,
                 20'h60000, 20'hABCDE, 20'hFFFFC};
    foreach (unmapped[k]) begin
      env.expect_read(unmapped[k], RESP_DECERR, data, "unmapped");
      check(data == 32'd0, $sformatf("DECERR read of %h returned data %h", unmapped[k], data));
      env.expect_write(unmapped[k], 32'hFFFF_FFFF, RESP_DECERR, 4'hF, "unmapped");
      env.expect_write(unmapped[k], 32'h1234_5678, RESP_DECERR, 4'h0, "unmapped, no strobes");
    end
  endtask

  task automatic illegal_accesses();
    logic [19:0] read_only[$];
    logic [19:0] write_only[$];
    logic [19:0] unused[$];
    logic [31:0] data;
    logic [31:0] old_value;

    env.host.write_ok(csh_regs::scratch(), 32'h5EED_F00D);

    // unaligned addresses inside mapped windows
    env.expect_read(20'h0000E, RESP_SLVERR, data, "unaligned");
    env.expect_write(20'h0000D, 32'h0, RESP_SLVERR, 4'hF, "unaligned");
    env.expect_write(20'h10002, 32'h0, RESP_SLVERR, 4'hF, "unaligned shadow");
    env.read_value(csh_regs::scratch(), 32'h5EED_F00D, '1, "SCRATCH after illegal writes");

    read_only = '{20'(CSH_ID), 20'(CSH_VERSION), 20'(CSH_BUILD), 20'(CSH_IRQ_STATUS), 20'(CSH_IRQ_OUT), 20'(CSH_REG_TIMEOUTS), 20'(CSH_TB_INDEX_LO),
                  20'(CSH_TB_INDEX_HI), 20'(CSH_TB_EPOCH_COUNT), 20'(CSH_BAND_STATUS(0)), 20'(CSH_BAND_FAULT_COUNT(0)), 20'(CSH_BAND_START_LO(1)), 20'(CSH_RING_WR(0)), 20'(CSH_RING_STATUS(0)),
                  20'(CSH_RING_DROPS(0)), 20'(CSH_RING_MEAS_SKIPS), 20'(CSH_DUMP_STATUS), 20'(CSH_DUMPS_FORWARDED), 20'(CSH_LOCK_UPDATES), 20'(CSH_LOCK_STATUS(0)), 20'(CSH_CHANNELS),
                  20'(CSH_LATE_START), 20'(CSH_CHAN_STATUS(0)), 20'(CSH_LOOP_STATUS), 20'(CSH_LOOP_UPDATES)};
    foreach (read_only[k]) begin
      env.host.read_ok(read_only[k], old_value);
      env.expect_write(read_only[k], ~old_value, RESP_SLVERR, 4'hF, "read-only");
      if (read_only[k] != 20'(CSH_TB_INDEX_LO) && read_only[k] != 20'(CSH_TB_INDEX_HI)) begin
        env.read_value(read_only[k], old_value, '1, "read-only register after a write");
      end
    end

    write_only = '{20'(CSH_IRQ_SET), 20'(CSH_COMMIT), 20'(CSH_CODE_SLEW(0)), 20'(CSH_CARR_SLEW(0)), 20'(CSH_CODE_SLEW(27))};
    foreach (write_only[k]) env.expect_read(write_only[k], RESP_SLVERR, data, "write-only");

    unused = '{20'h00028, 20'h00100, 20'h00FFC, 20'h01044, 20'h01FFC, 20'h02050, 20'h020FC,
               20'h02150, 20'h040C4, 20'h04FFC, 20'h0502C, 20'h05170, 20'h0601C,
               20'h06170, 20'h08024, 20'h08470, 20'h088E0, 20'h08FFC, 20'h2000C, 20'h2011C,
               20'h201FC, 20'h2F020, 20'h2FFFC};
    foreach (unused[k]) begin
      env.expect_read(unused[k], RESP_SLVERR, data, "unused offset");
      env.expect_write(unused[k], 32'h0, RESP_SLVERR, 4'hF, "unused offset");
    end

    // shadow words 19 to 63 read 0 and refuse writes
    env.expect_read(csh_regs::shadow(3, 19), RESP_OKAY, data, "reserved shadow word");
    check(data == 0, $sformatf("reserved shadow word reads %h", data));
    env.expect_write(csh_regs::shadow(3, 19), 32'hFFFF_FFFF, RESP_SLVERR, 4'hF, "reserved shadow word");
    env.expect_write(csh_regs::shadow(27, 63), 32'hFFFF_FFFF, RESP_SLVERR, 4'hF, "reserved shadow word");

    // values the register tables refuse, with the register left as it was
    env.host.read_ok(20'(CSH_INTCFG(0)), old_value);
    env.expect_write(20'(CSH_INTCFG(0)), 32'h0000_0000, RESP_SLVERR, 4'hF, "INTCFG with 0 periods");
    env.expect_write(20'(CSH_INTCFG(0)), 32'h0000_0315, RESP_SLVERR, 4'hF, "INTCFG with 21 periods");
    env.expect_write(20'(CSH_INTCFG(0)), 32'h0000_0404, RESP_SLVERR, 4'hF, "INTCFG with phase 4 of 4");
    env.read_value(20'(CSH_INTCFG(0)), old_value, '1, "INTCFG after refused writes");
    env.host.read_ok(csh_regs::lock_ctrl(), old_value);
    env.expect_write(csh_regs::lock_ctrl(), 32'h0000_0004, RESP_SLVERR, 4'hF, "LOCK_COUNT 0");
    env.read_value(csh_regs::lock_ctrl(), old_value, '1, "LOCK_CTRL after a refused write");
    env.expect_write(csh_regs::ring(0, 'h08), 32'd56, RESP_SLVERR, 4'hF, "ring SIZE below 64");
    env.read_value(csh_regs::ring(0, 'h08), 32'd0, '1, "ring SIZE after a refused write");
    env.expect_write(csh_regs::commit(), 32'd28, RESP_SLVERR, 4'hF, "COMMIT of channel 28");
    env.expect_write(csh_regs::commit(), 32'd127, RESP_SLVERR, 4'hF, "COMMIT of channel 127");
    env.read_value(csh_regs::scratch(), 32'h5EED_F00D, '1, "SCRATCH at the end");
  endtask

  // rows that the channel manager refuses send nothing, so the channel stays idle
  task automatic refused_commits();
    chan_cfg_t row;
    row = '0;
    row.code.len_m1 = 14'd1022;
    row.code_freq = 32'h7FFF_FFFF;
    row.start_index = 48'h4000_0000_0000;
    row.start_chip = 14'd1023;
    env.write_shadow(5, row);
    env.expect_write(csh_regs::commit(), 32'd5, RESP_SLVERR, 4'hF, "COMMIT with start_chip past len_m1");
    env.read_value(csh_regs::chan_status(5), 32'h0, 32'h0001_FF03, "CHAN_STATUS after a refused commit");
    row.start_chip = 14'd1022;
    row.code_freq = 32'h8000_0000;
    env.write_shadow(5, row);
    env.expect_write(csh_regs::commit(), 32'd5, RESP_SLVERR, 4'hF, "COMMIT with code_freq of 2^31");
    env.read_value(csh_regs::chan_status(5), 32'h0, 32'h0001_FF03, "CHAN_STATUS after a refused commit");

    // the largest legal values arm the channel, and disable now returns it to idle
    row.code_freq = 32'h7FFF_FFFF;
    env.write_shadow(5, row);
    env.expect_write(csh_regs::commit(), 32'd5, RESP_OKAY, 4'hF, "COMMIT at the limits");
    env.wait_cycles(SLOTS * 3);
    env.read_value(csh_regs::chan_status(5), 32'h1, 32'h0000_FF03, "CHAN_STATUS after a legal commit");
    env.expect_write(csh_regs::commit(), 32'h105, RESP_OKAY, 4'hF, "disable now");
    env.wait_cycles(SLOTS * 3);
    env.read_value(csh_regs::chan_status(5), 32'h0, 32'h0001_FF03, "CHAN_STATUS after disable now");
  endtask

  task automatic reset_values();
    reg_value_t values[$];
    values = '{'{20'(CSH_ID), CSH_ID_VALUE}, '{20'(CSH_VERSION), 32'h0001_0000},
               '{20'(CSH_BUILD), 32'h1001_1C22}, '{20'(CSH_SCRATCH), 32'h0}, '{20'(CSH_IRQ_PENDING), 32'h0},
               '{20'(CSH_IRQ_ENABLE), 32'h0}, '{20'(CSH_IRQ_STATUS), 32'h0}, '{20'(CSH_IRQ_OUT), 32'h0},
               '{20'(CSH_REG_TIMEOUTS), 32'h0}, '{20'(CSH_TB_CTRL), 32'h0}, '{20'(CSH_TB_EPOCH_PERIOD), 32'd4_092_000},
               '{20'(CSH_TB_PPS_PERIOD), 32'd40_920_000}, '{20'(CSH_TB_PPS_WIDTH), 32'd57_288_000},
               '{20'(CSH_BAND_AGC(0)), 32'h20}, '{20'(CSH_BAND_REQUANT(0)), 32'h0030_2010}, '{20'(CSH_BAND_STAT_WINDOW(0)), 32'd4091},
               '{20'(CSH_BAND_AGC(1)), 32'h20}, '{20'(CSH_RING_CTRL(0)), 32'h0}, '{20'(CSH_RING_CTRL(1)), 32'h0},
               '{20'(CSH_DUMP_CTRL), 32'h0}, '{20'(CSH_PROMPT_MASK(0)), 32'h0FFF_FFFF}, '{20'(CSH_PROMPT_MASK(1)), 32'h0},
               '{20'(CSH_PROMPT_MASK(2)), 32'h0}, '{20'(CSH_INTCFG(0)), 32'h1}, '{20'(CSH_INTCFG(27)), 32'h1},
               '{20'(CSH_LOCK_CTRL), 32'h0305}, '{20'(CSH_CN0_THRESH), 32'h1C00}, '{20'(CSH_CARR_THRESH), 32'd64},
               '{20'(CSH_FREQ_THRESH), 32'd64}, '{20'(CSH_CHANNELS), 32'd28}, '{20'(CSH_CHAN_STATUS(27)), 32'h0},
               '{20'(CSH_WIN_SHADOW(0) + 32'h0), 32'h0}, '{20'(CSH_WIN_SHADOW(27) + 32'h48), 32'h0}, '{20'(CSH_LOOP_CTRL(0)), 32'h0},
               '{20'(CSH_LOOP_SLACK_MIN), 32'h7FFF}, '{20'(CSH_LOOP_QUEUE_MAX), 32'h0}};
    foreach (values[k]) env.read_value(values[k].addr, values[k].value, '1, "reset value");
  endtask

  task automatic interrupts();
    logic [1:0] resp;
    logic [31:0] data;

    pending = '0;
    enable = '0;
    check_irq("after reset");

    // pending bits without enables reach no output
    env.host.write_ok(20'(CSH_IRQ_SET), 32'(AllSources));
    pending = AllSources;
    check_irq("all set, none enabled");

    // one source enabled at a time
    for (int s = 0; s < Sources; s++) begin
      enable = Sources'(1) << s;
      env.host.write_ok(csh_regs::irq_enable(), 32'(enable));
      check_irq($sformatf("source %0d enabled alone", s));
    end

    // clearing one pending bit at a time with everything enabled
    enable = AllSources;
    env.host.write_ok(csh_regs::irq_enable(), 32'(enable));
    for (int s = Sources - 1; s >= 0; s--) begin
      env.host.write_ok(csh_regs::irq_pending(), 32'(1) << s);
      pending[s] = 1'b0;
      check_irq($sformatf("source %0d cleared", s));
    end

    // byte strobes on the set, clear and enable writes
    env.host.write(20'(CSH_IRQ_SET), 32'hFFFF_FFFF, resp, 4'b0001);
    check(resp == RESP_OKAY, "IRQ_SET with one strobe");
    pending = 16'h00FF;
    check_irq("set through byte 0");
    env.host.write(csh_regs::irq_pending(), 32'hFFFF_FFFF, resp, 4'b0010);
    check(resp == RESP_OKAY, "IRQ_PENDING with one strobe");
    check_irq("clear through byte 1 only");
    env.host.write(20'(CSH_IRQ_SET), 32'hFFFF_FFFF, resp, 4'b0010);
    pending = AllSources;
    check_irq("set through byte 1");
    env.host.write(csh_regs::irq_pending(), 32'hFFFF_FFFF, resp, 4'b0001);
    pending = 16'hFF00;
    check_irq("clear through byte 0");
    env.host.write(csh_regs::irq_enable(), 32'h0, resp, 4'b0010);
    enable = 16'h00FF;
    check_irq("enable cleared through byte 1");

    // random set, clear and enable writes against the testbench's bits
    for (int k = 0; k < RandomIrqWrites; k++) begin
      logic [31:0] value;
      logic [3:0] strb;
      logic [31:0] mask;
      int kind;
      value = $urandom();
      strb = 4'($urandom_range(15, 1));
      mask = strobe_mask(strb);
      kind = $urandom_range(2);
      case (kind)
        0: begin
          env.host.write(20'(CSH_IRQ_SET), value, resp, strb);
          pending |= Sources'(value & mask);
        end
        1: begin
          env.host.write(csh_regs::irq_pending(), value, resp, strb);
          pending &= ~Sources'(value & mask);
        end
        default: begin
          env.host.write(csh_regs::irq_enable(), value, resp, strb);
          enable = (enable & ~Sources'(mask)) | Sources'(value & mask);
        end
      endcase
      check(resp == RESP_OKAY, "interrupt register write");
      check_irq($sformatf("random write %0d", k));
    end

    // real sources: an event mark and the 1PPS edge
    env.host.write_ok(csh_regs::irq_pending(), 32'(AllSources));
    env.host.write_ok(csh_regs::irq_enable(), 32'h0C00);
    pending = '0;
    enable = 16'h0C00;
    check_irq("before the event mark");
    u_harness.misc.event_mark = 1'b1;
    env.wait_cycles(10);
    u_harness.misc.event_mark = 1'b0;
    pending[11] = 1'b1;
    check_irq("after the event mark");
    env.host.read_ok(csh_regs::tb_index(), data);
    env.host.write_ok(20'(CSH_TB_PPS_FIRST_LO), data + 32'd20);
    env.host.write_ok(20'(CSH_TB_PPS_FIRST_HI), 32'd0);
    env.host.write_ok(20'(CSH_TB_PPS_PERIOD), 32'd1000);
    env.host.write_ok(20'(CSH_TB_PPS_WIDTH), 32'd5);
    env.host.write_ok(csh_regs::tb_ctrl(), 32'h2);
    env.wait_cycles(SLOTS * 40);
    check(env.pps_rises.size() >= 1, "no 1PPS edge");
    pending[10] = 1'b1;
    check_irq("after the 1PPS edge");
    env.host.write_ok(csh_regs::tb_ctrl(), 32'h0);
    env.host.write_ok(csh_regs::irq_pending(), 32'h0400);
    pending[10] = 1'b0;
    check_irq("1PPS cleared");
  endtask

  initial begin
    // the harness sets its band handles at time 0
    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.prompts_may_drop = 1'b1;
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.watchdog_limit = 64'd2_000_000;

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);

    reset_values();
    decode_errors();
    illegal_accesses();
    refused_commits();
    interrupts();
    check(env.irq_rises[4] >= 2, $sformatf("irq_o[4] rose %0d times", env.irq_rises[4]));
    finish_test();
    $finish;
  end
endmodule
