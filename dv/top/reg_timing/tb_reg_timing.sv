module tb_reg_timing;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam longint Index48 = 64'h0000_FFFF_FFFF_FFFF;

  // rows of the register access timing table
  typedef enum int {
    RowNoUnit,
    RowGlobal,
    RowTimebase,
    RowBand,
    RowMit,
    RowRing,
    RowDump,
    RowLock,
    RowAcq,
    RowLoop,
    RowCoef,
    RowStatus,
    RowShadow,
    RowCommit,
    RowCommitRefused,
    RowCommitRange,
    RowSlew,
    RowCodeRam
  } row_e;

  class reg_access;
    bit           write;
    logic [19:0]  addr;
    logic [31:0]  data;
    logic [3:0]   strb;
    row_e         row;
    int           chan;
    logic [1:0]   want_resp;
    string        what;
    // seen at the ports
    longint       t0;
    longint       first;
    longint       hs;
    logic [1:0]   resp;
    logic [31:0]  rdata;
    // from the rules
    longint       launch;
    longint       u;
    longint       want_first;
    bit           done;

    function new(bit w, logic [19:0] a, logic [31:0] d, row_e r, logic [1:0] expect_resp,
                 string text, int c = 0, logic [3:0] s = 4'hF);
      write = w;
      addr = a;
      data = d;
      row = r;
      want_resp = expect_resp;
      what = text;
      chan = c;
      strb = s;
      t0 = -1;
      first = -1;
      hs = -1;
      done = 1'b0;
    endfunction
  endclass

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  // handshakes and responses seen at the slave ports, in order
  longint     aw_hs[$];
  longint     w_hs[$];
  longint     ar_hs[$];
  longint     b_first[$];
  longint     b_hs[$];
  logic [1:0] b_resp[$];
  longint     r_first[$];
  longint     r_hs[$];
  logic [1:0] r_resp[$];
  logic [31:0] r_data[$];
  bit         b_open = 1'b0;
  bit         r_open = 1'b0;

  // pins
  longint     irq_rise[5][$];
  longint     irq_fall[5][$];
  longint     pps_rise[$];

  // accesses issued and not yet matched, and the register slave's state between them
  reg_access  writes_out[$];
  reg_access  reads_out[$];
  reg_access  batch[$];
  longint     slave_free;
  bit         last_was_write;
  int         timed;
  int         late_launches;

  always @(posedge u_harness.clk) begin
    logic [4:0] irq_now;
    if (u_harness.axil.awvalid === 1'b1 && u_harness.axil.awready === 1'b1) aw_hs.push_back(cycle);
    if (u_harness.axil.wvalid === 1'b1 && u_harness.axil.wready === 1'b1) w_hs.push_back(cycle);
    if (u_harness.axil.arvalid === 1'b1 && u_harness.axil.arready === 1'b1) ar_hs.push_back(cycle);
    if (u_harness.axil.bvalid === 1'b1 && !b_open) begin
      b_first.push_back(cycle);
      b_resp.push_back(u_harness.axil.bresp);
      b_open = 1'b1;
    end
    if (u_harness.axil.bvalid === 1'b1 && u_harness.axil.bready === 1'b1) begin
      b_hs.push_back(cycle);
      b_open = 1'b0;
    end
    if (u_harness.axil.rvalid === 1'b1 && !r_open) begin
      r_first.push_back(cycle);
      r_resp.push_back(u_harness.axil.rresp);
      r_data.push_back(u_harness.axil.rdata);
      r_open = 1'b1;
    end
    if (u_harness.axil.rvalid === 1'b1 && u_harness.axil.rready === 1'b1) begin
      r_hs.push_back(cycle);
      r_open = 1'b0;
    end
  end

  // an event mark raised in the middle of cycle mark_at and held for four cycles
  longint     mark_at = -1;

  initial begin
    forever begin
      @(posedge u_harness.clk);
      if (mark_at >= 0 && cycle == mark_at - 1) begin
        #(0.5 * CORE_PERIOD_NS);
        u_harness.misc.event_mark = 1'b1;
        repeat (4) @(posedge u_harness.clk);
        u_harness.misc.event_mark = 1'b0;
        mark_at = -1;
      end
    end
  end

  // levels of irq_o and pps_o in each cycle, as rises and falls
  initial begin
    logic [4:0] last_irq;
    logic last_pps;
    last_irq = '0;
    last_pps = 1'b0;
    forever begin
      @(posedge u_harness.clk);
      if (!core_up) continue;
      for (int g = 0; g < 5; g++) begin
        if (u_harness.misc.irq[g] === 1'b1 && last_irq[g] !== 1'b1) irq_rise[g].push_back(cycle);
        if (u_harness.misc.irq[g] !== 1'b1 && last_irq[g] === 1'b1) irq_fall[g].push_back(cycle);
      end
      if (u_harness.misc.pps === 1'b1 && last_pps !== 1'b1) pps_rise.push_back(cycle);
      last_irq = u_harness.misc.irq;
      last_pps = u_harness.misc.pps;
    end
  end

  function automatic int slot_of(longint c);
    return int'((c - round0_cycle) % longint'(SLOTS));
  endfunction

  function automatic longint count_of_cycle(longint c);
    return (c - round0_cycle) / longint'(SLOTS);
  endfunction

  // round index of the round that contains cycle c, 48 bits
  function automatic longint index_at(longint c);
    return csh_round_map::index_of(count_of_cycle(c)) & Index48;
  endfunction

  function automatic longint cycle_at(longint count, int slot);
    return round0_cycle + count * longint'(SLOTS) + longint'(slot);
  endfunction

  // first cycle at or after c in round slot s
  function automatic longint next_in_slot(longint c, int s);
    longint t;
    t = c;
    while (slot_of(t) != s) t++;
    return t;
  endfunction

  // first cycle of the response by the table of Register access timing, with the slave idle
  // of other traffic (no handoff, no other update record)
  function automatic longint response_cycle(reg_access a);
    longint u;
    longint t;
    u = a.u;
    case (a.row)
      RowNoUnit: return u;
      RowGlobal: return u + 1;
      RowTimebase, RowLock, RowAcq, RowLoop: return u + 2;
      RowBand, RowMit, RowDump: return u + 3;
      RowRing: return u + 4;
      RowCoef: begin
        t = u + 1;
        while (slot_of(t) % 2 != 0) t++;
        return t + 3;
      end
      RowStatus, RowCommitRange: return u + 2;
      RowShadow, RowCommitRefused: return u + 4;
      RowCommit: begin
        t = u + 3;
        while (!(((slot_of(t) - a.chan % SLOTS + SLOTS) % SLOTS) inside {12, 13})) t++;
        return t + 2;
      end
      RowSlew: return u + 4;
      RowCodeRam: return next_in_slot(u + 1, (a.chan % SLOTS + 7) % SLOTS) + 2;
      default: return -1;
    endcase
  endfunction

  // accesses presented from one process: each write's AW and W, and each read's AR, first
  // valid in the cycle given for it or, when later, the cycle after the handshake of the
  // access of its kind before it; returns after the last handshake
  task automatic present_list(reg_access list[$], longint from[$]);
    virtual csh_axil_if vif;
    int writes[$];
    int reads[$];
    int w_at;
    int r_at;
    bit w_busy;
    bit r_busy;
    bit aw_done;
    bit w_done;
    bit drop_aw;
    bit drop_w;
    bit drop_ar;
    int guard;
    vif = env.host.vif;
    guard = 0;
    drop_aw = 1'b0;
    drop_w = 1'b0;
    drop_ar = 1'b0;
    foreach (list[k]) begin
      if (list[k].write) writes.push_back(k);
      else reads.push_back(k);
      if (from[k] > 0 && cycle >= from[k]) fail($sformatf("%s: presented too late for cycle %0d", list[k].what, from[k]));
    end
    w_at = 0;
    r_at = 0;
    w_busy = 1'b0;
    r_busy = 1'b0;
    aw_done = 1'b0;
    w_done = 1'b0;
    forever begin
      // valid from the next cycle
      if (!w_busy && w_at < writes.size() && from[writes[w_at]] <= cycle + 1) begin
        reg_access a;
        a = list[writes[w_at]];
        writes_out.push_back(a);
        vif.awvalid <= 1'b1;
        vif.awaddr <= a.addr;
        vif.wvalid <= 1'b1;
        vif.wdata <= a.data;
        vif.wstrb <= a.strb;
        w_busy = 1'b1;
        aw_done = 1'b0;
        w_done = 1'b0;
        drop_aw = 1'b0;
        drop_w = 1'b0;
      end
      if (!r_busy && r_at < reads.size() && from[reads[r_at]] <= cycle + 1) begin
        reg_access a;
        a = list[reads[r_at]];
        reads_out.push_back(a);
        vif.arvalid <= 1'b1;
        vif.araddr <= a.addr;
        r_busy = 1'b1;
        drop_ar = 1'b0;
      end

      // one nonblocking write per valid and time step, so the next access keeps its valid
      if (drop_aw) vif.awvalid <= 1'b0;
      if (drop_w) vif.wvalid <= 1'b0;
      if (drop_ar) vif.arvalid <= 1'b0;
      drop_aw = 1'b0;
      drop_w = 1'b0;
      drop_ar = 1'b0;
      if (!w_busy && !r_busy && w_at >= writes.size() && r_at >= reads.size()) break;
      @(posedge u_harness.clk);
      if ((w_busy || r_busy) && ++guard > 4000) begin
        $fatal(1, "accesses not accepted by cycle %0d: write %0d of %0d (AW %0d W %0d, awready %b wready %b), read %0d of %0d (arready %b)",
               cycle, w_at, writes.size(), aw_done, w_done, vif.awready, vif.wready, r_at, reads.size(), vif.arready);
      end

      // handshakes of the cycle that just ended
      if (w_busy) begin
        if (!aw_done && vif.awvalid && vif.awready) begin
          aw_done = 1'b1;
          drop_aw = 1'b1;
        end
        if (!w_done && vif.wvalid && vif.wready) begin
          w_done = 1'b1;
          drop_w = 1'b1;
        end
        if (aw_done && w_done) begin
          batch.push_back(list[writes[w_at]]);
          w_busy = 1'b0;
          w_at++;
        end
      end
      if (r_busy && vif.arvalid && vif.arready) begin
        drop_ar = 1'b1;
        batch.push_back(list[reads[r_at]]);
        r_busy = 1'b0;
        r_at++;
      end
    end
  endtask

  task automatic present(reg_access a, longint from);
    reg_access list[$];
    longint at[$];
    list.push_back(a);
    at.push_back(from);
    present_list(list, at);
  endtask

  // waits for every response, matches the port events to the accesses and checks the
  // response cycle that the launch rule and the timing table give
  task automatic settle();
    int guard;
    guard = 0;
    while (writes_out.size() > b_hs.size() || reads_out.size() > r_hs.size() ||
           aw_hs.size() < writes_out.size() || w_hs.size() < writes_out.size() ||
           ar_hs.size() < reads_out.size()) begin
      @(posedge u_harness.clk);
      if (++guard > 4000) begin
        $fatal(1, "register accesses never answered: %0d writes, %0d B, %0d AW, %0d W, %0d reads, %0d R, %0d AR",
               writes_out.size(), b_hs.size(), aw_hs.size(), w_hs.size(), reads_out.size(), r_hs.size(), ar_hs.size());
      end
    end
    @(posedge u_harness.clk);
    while (writes_out.size() > 0) begin
      reg_access a;
      longint aw;
      longint w;
      a = writes_out.pop_front();
      aw = aw_hs.pop_front();
      w = w_hs.pop_front();
      a.t0 = (aw > w) ? aw : w;
      a.first = b_first.pop_front();
      a.hs = b_hs.pop_front();
      a.resp = b_resp.pop_front();
    end
    while (reads_out.size() > 0) begin
      reg_access a;
      a = reads_out.pop_front();
      a.t0 = ar_hs.pop_front();
      a.first = r_first.pop_front();
      a.hs = r_hs.pop_front();
      a.resp = r_resp.pop_front();
      a.rdata = r_data.pop_front();
    end
    evaluate();
  endtask

  // the launch rule: first cycle L >= t0 + 1 with no access in progress, a waiting read
  // and write alternating, starting with the kind not launched last
  function automatic void evaluate();
    reg_access writes[$];
    reg_access reads[$];
    foreach (batch[k]) begin
      if (batch[k].write) writes.push_back(batch[k]);
      else reads.push_back(batch[k]);
    end
    batch.delete();
    while (writes.size() > 0 || reads.size() > 0) begin
      longint earliest;
      bit write_ready;
      bit read_ready;
      reg_access a;
      earliest = 64'h7FFF_FFFF_FFFF_FFFF;
      if (writes.size() > 0 && writes[0].t0 + 1 < earliest) earliest = writes[0].t0 + 1;
      if (reads.size() > 0 && reads[0].t0 + 1 < earliest) earliest = reads[0].t0 + 1;
      if (slave_free > earliest) earliest = slave_free;
      write_ready = writes.size() > 0 && writes[0].t0 + 1 <= earliest;
      read_ready = reads.size() > 0 && reads[0].t0 + 1 <= earliest;
      if (write_ready && read_ready) a = last_was_write ? reads.pop_front() : writes.pop_front();
      else if (write_ready) a = writes.pop_front();
      else a = reads.pop_front();
      a.launch = earliest;
      a.u = earliest + 1;
      a.want_first = response_cycle(a);
      last_was_write = a.write;
      slave_free = a.hs + 1;
      a.done = 1'b1;
      timed++;
      if (a.launch > a.t0 + 1) late_launches++;
      check(a.first == a.want_first,
            $sformatf("%s (%s %h): handshake %0d, launch %0d, response from %0d, expected %0d (U + %0d)",
                      a.what, a.write ? "write" : "read", a.addr, a.t0, a.launch, a.first,
                      a.want_first, a.want_first - a.u));
      check(a.resp == a.want_resp, $sformatf("%s (%s %h): response %0d, expected %0d", a.what,
                                             a.write ? "write" : "read", a.addr, a.resp, a.want_resp));
    end
  endfunction

  // one access alone, presented so that its U falls in cycle u_target with the slave idle
  task automatic single(reg_access a, longint u_target);
    present(a, u_target - 2);
    settle();
    check(a.u == u_target, $sformatf("%s: U in %0d, aimed at %0d", a.what, a.u, u_target));
  endtask

  // two accesses presented from their own cycles, then checked together
  task automatic pair(reg_access a, longint a_from, reg_access b, longint b_from);
    reg_access list[$];
    longint at[$];
    list = '{a, b};
    at = '{a_from, b_from};
    present_list(list, at);
    settle();
  endtask

  task automatic single_now(reg_access a, int slot = -1);
    longint u;
    u = cycle + 6;
    if (slot >= 0) u = next_in_slot(u, slot);
    single(a, u);
  endtask

  function automatic reg_access rd(logic [19:0] addr, row_e row, string what,
                                   logic [1:0] expect_resp = RESP_OKAY, int c = 0);
    reg_access a = new(1'b0, addr, '0, row, expect_resp, what, c);
    return a;
  endfunction

  function automatic reg_access wr(logic [19:0] addr, logic [31:0] data, row_e row, string what,
                                   logic [1:0] expect_resp = RESP_OKAY, int c = 0,
                                   logic [3:0] strb = 4'hF);
    reg_access a = new(1'b1, addr, data, row, expect_resp, what, c, strb);
    return a;
  endfunction

  // a 256-sample code period: 15 chips at 15/256 chip per sample
  function automatic chan_cfg_t short_row(longint start);
    chan_cfg_t cfg;
    cfg = '0;
    cfg.code.src = CodeLfsr;
    cfg.code.len_m1 = CHIP_W'(14);
    cfg.code.lfsr[0].len_m1 = LFSR_LEN_W'(3);
    cfg.code.lfsr[0].taps = LFSR_W'('b1001);
    cfg.code.lfsr[0].out_mask = LFSR_W'('b1000);
    cfg.code.lfsr[0].init0 = LFSR_W'(1);
    cfg.band = '0;
    cfg.load_freq = 1'b1;
    cfg.carr_freq = 32'd1000000;
    cfg.code_freq = 32'(15) << 24;
    cfg.start_index = INDEX_W'(start);
    return cfg;
  endfunction

  // the shadow row through timed writes, each checked, then the COMMIT
  task automatic timed_commit(int c, chan_cfg_t cfg, bit disable_now = 1'b0);
    if (!disable_now) begin
      for (int w = 0; w < 19; w++) begin
        single_now(wr(csh_regs::shadow(c, w), cfg_word(cfg, w), RowShadow,
                      $sformatf("shadow word %0d of channel %0d", w, c), RESP_OKAY, c), w % SLOTS);
      end

    end
    single_now(wr(csh_regs::commit(), 32'(c) | (disable_now ? 32'h100 : 32'h0), RowCommit,
                  $sformatf("COMMIT %s of channel %0d", disable_now ? "disable now" : "commit", c),
                  RESP_OKAY, c), (c * 5) % SLOTS);
  endtask

  // every row of the table, each from several round slots, with refused and undecoded cases
  task automatic response_rows();
    chan_cfg_t cfg;
    logic [31:0] value;
    for (int s = 0; s < SLOTS; s += 3) begin
      single_now(rd(20'(CSH_ID), RowGlobal, "ID"), s);
      single_now(wr(20'(CSH_SCRATCH), 32'(s) * 32'h0101_0101, RowGlobal, "SCRATCH"), s);
      single_now(rd(20'(CSH_IRQ_SET), RowGlobal, "IRQ_SET read", RESP_SLVERR), s);
      single_now(rd(20'h00800, RowGlobal, "unused global offset", RESP_SLVERR), s);
      single_now(rd(20'(CSH_TB_EPOCH_PERIOD), RowTimebase, "EPOCH_PERIOD"), s);
      single_now(wr(20'(CSH_TB_PPS_WIDTH), 32'd1, RowTimebase, "PPS_WIDTH"), s);
      single_now(wr(20'(CSH_TB_INDEX_LO), 32'd0, RowTimebase, "INDEX_LO write", RESP_SLVERR), s);
      single_now(rd(csh_regs::band_status(0), RowBand, "band 0 STATUS"), s);
      single_now(wr(csh_regs::band_requant(1), 32'h0030_2010, RowBand, "band 1 REQUANT"), s);
      single_now(wr(csh_regs::band_status(1), 32'd0, RowBand, "band 1 STATUS write", RESP_SLVERR), s);
      single_now(rd(csh_regs::mitigation(1, 'h10), RowMit, "mitigation DETECT"), s);
      single_now(wr(csh_regs::mitigation(1, 'h10), 32'h0008_7F40, RowMit, "mitigation DETECT write"), s);
      single_now(wr(csh_regs::mitigation(1, 'h1C), 32'd0, RowMit, "mitigation PULSES write", RESP_SLVERR), s);
      single_now(rd(csh_regs::ring(0, 'h08), RowRing, "ring SIZE"), s);
      single_now(rd(20'(CSH_RING_MEAS_SKIPS), RowRing, "MEAS_SKIPS"), s);
      single_now(wr(csh_regs::ring(1, 'h0C), 32'd0, RowRing, "ring WR write", RESP_SLVERR), s);
      single_now(rd(20'(CSH_DUMPS_FORWARDED), RowDump, "DUMPS_FORWARDED"), s);
      single_now(wr(20'(CSH_INTCFG(3)), 32'd1, RowDump, "INTCFG"), s);
      single_now(wr(20'(CSH_INTCFG(3)), 32'd0, RowDump, "INTCFG of 0 periods", RESP_SLVERR), s);
      single_now(rd(csh_regs::lock_ctrl(), RowLock, "LOCK_CTRL"), s);
      single_now(wr(csh_regs::cn0_thresh(), 32'h1C00, RowLock, "CN0_THRESH"), s);
      single_now(wr(csh_regs::lock_ctrl(), 32'd5, RowLock, "LOCK_CTRL with LOCK_COUNT 0", RESP_SLVERR), s);
      single_now(rd(20'(CSH_ACQ_STATUS), RowAcq, "ACQ_STATUS"), s);
      single_now(wr(20'(CSH_ACQ_CODE), 32'd1022, RowAcq, "ACQ_CODE"), s);
      single_now(rd(20'(CSH_ACQ_CMD), RowAcq, "ACQ_CMD read", RESP_SLVERR), s);
      single_now(rd(csh_regs::loop_ctrl(5), RowLoop, "loop CTRL"), s);
      single_now(wr(csh_regs::loop_nom(5), 32'd107374182, RowLoop, "loop NOM"), s);
      single_now(rd(20'(CSH_LOOP_UPDATES), RowLoop, "loop UPDATES"), s);
      single_now(wr(20'(CSH_LOOP_UPDATES), 32'd0, RowLoop, "loop UPDATES write", RESP_SLVERR), s);
      single_now(rd(20'(CSH_CHANNELS), RowStatus, "CHANNELS"), s);
      single_now(rd(csh_regs::chan_status(9), RowStatus, "CHAN_STATUS"), s);
      single_now(wr(20'(CSH_LATE_UPDATE), 32'd0, RowStatus, "LATE_UPDATE write", RESP_SLVERR), s);
      single_now(rd(csh_regs::shadow(6, 4), RowShadow, "shadow word 4"), s);
      single_now(rd(csh_regs::shadow(6, 19), RowStatus, "shadow word 19"), s);
      single_now(wr(csh_regs::shadow(6, 30), 32'd1, RowStatus, "shadow word 30 write", RESP_SLVERR), s);
      single_now(wr(csh_regs::commit(), 32'(Channels), RowCommitRange, "COMMIT of channel 28",
                    RESP_SLVERR), s);
      single_now(wr(20'h09000, 32'd1, RowNoUnit, "unmapped write", RESP_DECERR), s);
      single_now(rd(csh_regs::band_status(2), RowNoUnit, "band C window", RESP_DECERR), s);
      single_now(rd(20'h0380C, RowNoUnit, "mitigation of band C", RESP_DECERR), s);
      single_now(rd(20'h00006, RowNoUnit, "unaligned global read", RESP_SLVERR), s);
      single_now(wr(20'h05102, 32'd1, RowNoUnit, "unaligned dump manager write", RESP_SLVERR), s);
      single_now(wr(20'(CSH_SCRATCH), 32'hFFFF_FFFF, RowNoUnit, "SCRATCH write without strobes",
                    RESP_OKAY, 0, 4'h0), s);
      single_now(wr(20'(CSH_CODE_SLEW(4)), 32'd256, RowSlew, "CODE_SLEW of an idle channel"), s);
      single_now(wr(20'(CSH_CARR_SLEW(17)), 32'd256, RowSlew, "CARR_SLEW of an idle channel"), s);
    end

    // slot-dependent rows from every slot
    for (int s = 0; s < SLOTS; s++) begin
      single_now(wr(csh_regs::loop_coef(2, s % 4, s % 7), 32'(s * 97), RowCoef, "coefficient write"), s);
      single_now(rd(csh_regs::loop_coef(2, s % 4, s % 7), RowCoef, "coefficient read"), s);
      single_now(wr(csh_regs::code_ram(s + 3, s), 32'hA5A5_0000 + 32'(s), RowCodeRam, "code RAM write",
                    RESP_OKAY, s + 3), s);
      single_now(rd(csh_regs::code_ram(s + 3, s), RowCodeRam, "code RAM read", RESP_OKAY, s + 3), s);
      single_now(wr(csh_regs::code_ram(s + 3, 1), 32'h1, RowCodeRam, "code RAM write with two strobes",
                    RESP_SLVERR, s + 3, 4'h3), s);
    end

    // a refused row, then a commit and a disable now of every slot
    cfg = short_row(64'h7FFF_0000);
    cfg.start_chip = CHIP_W'(15);
    for (int w = 0; w < 19; w++) single_now(wr(csh_regs::shadow(20, w), cfg_word(cfg, w), RowShadow,
                                               "shadow write", RESP_OKAY, 20), w % SLOTS);
    single_now(wr(csh_regs::commit(), 32'd20, RowCommitRefused, "COMMIT of a row with start_chip 15",
                  RESP_SLVERR, 20));
    // a period of 254 samples, one below the shortest accepted
    cfg = short_row(64'h7FFF_0000);
    cfg.code_freq = 32'((longint'(15) * (64'd1 << 32) + 253) / 254);
    for (int w = 0; w < 19; w++) single_now(wr(csh_regs::shadow(22, w), cfg_word(cfg, w), RowShadow,
                                               "shadow write", RESP_OKAY, 22), w % SLOTS);
    single_now(wr(csh_regs::commit(), 32'd22, RowCommitRefused, "COMMIT of a row with a 254-sample period",
                  RESP_SLVERR, 22));
    // load_freq clear on a code under 255 chips, with a word that a loading row may have
    cfg = short_row(64'h7FFF_0000);
    cfg.load_freq = 1'b0;
    check(csh_model::commit_refused(cfg), "the model accepts a row with load_freq clear on 15 chips");
    for (int w = 0; w < 19; w++) single_now(wr(csh_regs::shadow(26, w), cfg_word(cfg, w), RowShadow,
                                               "shadow write", RESP_OKAY, 26), w % SLOTS);
    single_now(wr(csh_regs::commit(), 32'd26, RowCommitRefused, "COMMIT of a row with load_freq clear on 15 chips",
                  RESP_SLVERR, 26));
    for (int c = 0; c < SLOTS; c++) begin
      int chan;
      chan = (c % 2 == 0) ? c : c + 14;
      timed_commit(chan, short_row(64'h7FFF_0000));
      timed_commit(chan, short_row(64'h7FFF_0000), 1'b1);
    end
    begin
      reg_access a;
      a = rd(csh_regs::chan_status(20), RowStatus, "CHAN_STATUS after a refused commit");
      single_now(a);
      value = a.rdata;
    end
    check(value[1:0] == 2'd0 && value[16] == 1'b0, $sformatf("CHAN_STATUS of channel 20 %h after a refused commit", value));
    begin
      reg_access a;
      a = rd(csh_regs::chan_status(26), RowStatus, "CHAN_STATUS after a refused commit");
      single_now(a);
      value = a.rdata;
    end
    check(value[1:0] == 2'd0 && value[16] == 1'b0, $sformatf("CHAN_STATUS of channel 26 %h after a refused commit", value));
  endtask

  // a write and a read waiting together, writes and reads behind slow accesses, and runs of
  // accesses presented back to back, all against the launch rule
  task automatic contention();
    $display("contention: a write and a read presented together");
    for (int k = 0; k < 6; k++) begin
      reg_access w;
      reg_access r;
      longint at;
      at = next_in_slot(cycle + 6, (3 * k) % SLOTS);
      w = wr(20'(CSH_SCRATCH), 32'(k), RowGlobal, "SCRATCH write, with a read in the same cycle");
      r = rd(20'(CSH_TB_EPOCH_PERIOD), RowTimebase, "EPOCH_PERIOD read, with a write in the same cycle");
      pair(w, at, r, at);
    end

    // a slow access, then a write and a read that wait behind it together
    $display("contention: a write and a read behind a slower access");
    for (int k = 0; k < 8; k++) begin
      reg_access slow;
      reg_access w;
      reg_access r;
      longint at;
      at = next_in_slot(cycle + 6, k % SLOTS);
      slow = (k % 2 == 0) ? wr(csh_regs::code_ram(24, 5), 32'(k), RowCodeRam, "code RAM write ahead", RESP_OKAY, 24)
                          : rd(20'(CSH_RING_MEAS_SKIPS), RowRing, "MEAS_SKIPS ahead");
      w = wr(csh_regs::loop_coef(1, 0, k % 7), 32'(k), RowCoef, "coefficient write behind");
      r = rd(csh_regs::band_status(k % 2), RowBand, "band STATUS read behind");
      begin
        reg_access list[$];
        longint starts[$];
        list = '{slow, w, r};
        starts = '{at, at + 2, at + 2};
        present_list(list, starts);
      end
      settle();
    end

    // runs of twelve accesses to random rows, each presented as soon as its channel is free
    $display("contention: runs of accesses back to back");
    for (int run = 0; run < 6; run++) begin
      reg_access list[$];
      for (int k = 0; k < 12; k++) begin
        int pick;
        pick = $urandom_range(7);
        case (pick)
          0: list.push_back(rd(20'(CSH_ID), RowGlobal, "ID in a run"));
          1: list.push_back(wr(20'(CSH_SCRATCH), $urandom(), RowGlobal, "SCRATCH in a run"));
          2: list.push_back(rd(20'(CSH_TB_PPS_SLOT), RowTimebase, "PPS_SLOT in a run"));
          3: list.push_back(wr(csh_regs::loop_coef(7, 1, 2), $urandom() & 32'h1F_FFFF, RowCoef,
                               "coefficient in a run"));
          4: list.push_back(rd(csh_regs::ring(2, 'h18), RowRing, "ring STATUS in a run"));
          5: list.push_back(rd(csh_regs::code_ram(11, 3), RowCodeRam, "code RAM read in a run", RESP_OKAY, 11));
          6: list.push_back(wr(20'(CSH_CARR_SLEW(25)), 32'd1, RowSlew, "CARR_SLEW in a run"));
          default: list.push_back(rd(20'(CSH_LOCK_UPDATES), RowLock, "LOCK_UPDATES in a run"));
        endcase
      end
      begin
        longint starts[$];
        bit first_write;
        bit first_read;
        first_write = 1'b1;
        first_read = 1'b1;
        // the first of each kind from a fixed cycle, every later one as soon as its channel frees
        foreach (list[k]) begin
          if (list[k].write) begin
            starts.push_back(first_write ? cycle + 4 : 0);
            first_write = 1'b0;
          end else begin
            starts.push_back(first_read ? cycle + 4 + run % 3 : 0);
            first_read = 1'b0;
          end
        end
        present_list(list, starts);
      end
      settle();
    end
  endtask

  // INDEX_LO returns the index of the round that contains U
  task automatic index_reads(int trials);
    for (int k = 0; k < trials; k++) begin
      reg_access a;
      longint u;
      int s;
      s = (SLOTS - 3 + k) % SLOTS;
      u = next_in_slot(cycle + 8, s);
      a = rd(20'(CSH_TB_INDEX_LO), RowTimebase, "INDEX_LO");
      single(a, u);
      check(longint'(a.rdata) == (index_at(a.u) & 64'hFFFF_FFFF),
            $sformatf("INDEX_LO with U in slot %0d of round count %0d reads %0d, expected %0d", slot_of(a.u),
                      count_of_cycle(a.u), a.rdata, index_at(a.u) & 64'hFFFF_FFFF));
    end
  endtask

  // reads of INDEX_LO and CTRL up to the end of round count last_count
  task automatic index_watch(longint last_count, longint preset_count, longint value, bit two = 1'b0,
                             longint value2 = 0);
    while (count_of_cycle(cycle) <= last_count) begin
      reg_access lo;
      reg_access ctrl;
      lo = rd(20'(CSH_TB_INDEX_LO), RowTimebase, "INDEX_LO around a preset");
      single(lo, cycle + 3);
      check(longint'(lo.rdata) == (index_at(lo.u) & 64'hFFFF_FFFF),
            $sformatf("INDEX_LO in slot %0d of round count %0d reads %h, expected %h (preset round %0d)",
                      slot_of(lo.u), count_of_cycle(lo.u), lo.rdata, index_at(lo.u) & 64'hFFFF_FFFF,
                      preset_count));
      ctrl = rd(20'(CSH_TB_CTRL), RowTimebase, "time base CTRL around a preset");
      single(ctrl, cycle + 3);
      begin
        bit armed;
        longint last_armed;
        last_armed = cycle_at((two ? preset_count + 1 : preset_count) - 1, SLOTS - 1);
        armed = (ctrl.u <= last_armed);
        check(ctrl.rdata[2] == armed,
              $sformatf("CTRL.PRESET with U in slot %0d of round count %0d reads %0d, expected %0d (preset round %0d)",
                        slot_of(ctrl.u), count_of_cycle(ctrl.u), ctrl.rdata[2], armed, preset_count));
      end
    end
  endtask

  // a preset armed by a CTRL write whose U lies in slot s: round r + 1 or r + 2 takes it
  task automatic preset_slot(int s, longint value);
    reg_access lo;
    reg_access hi;
    reg_access arm;
    longint u;
    longint count;
    longint p;
    lo = wr(20'(CSH_TB_PRESET_LO), value[31:0], RowTimebase, "PRESET_LO");
    hi = wr(20'(CSH_TB_PRESET_HI), {16'd0, value[47:32]}, RowTimebase, "PRESET_HI");
    single_now(lo);
    single_now(hi);
    u = next_in_slot(cycle + 6, s);
    count = count_of_cycle(u);
    p = count + ((s <= 11) ? 1 : 2);
    csh_round_map::add_preset(p, value);
    arm = wr(20'(CSH_TB_CTRL), 32'(CSH_TB_CTRL_PRESET), RowTimebase, "CTRL with PRESET");
    // a read waits behind the arming write, so its U falls four cycles after the write's
    begin
      reg_access first;
      first = rd(20'(CSH_TB_INDEX_LO), RowTimebase, "INDEX_LO behind a preset");
      pair(arm, u - 2, first, u - 1);
      check(arm.u == u, $sformatf("preset write: U in %0d, aimed at %0d", arm.u, u));
      check(longint'(first.rdata) == (index_at(first.u) & 64'hFFFF_FFFF),
              $sformatf("INDEX_LO behind a preset armed in slot %0d: U in slot %0d of round count %0d reads %h, expected %h",
                        s, slot_of(first.u), count_of_cycle(first.u), first.rdata,
                        index_at(first.u) & 64'hFFFF_FFFF));
    end
    $display("preset armed with U in slot %0d of round count %0d: round %0d carries %h", s, count, p, value);
    index_watch(p + 1, p, value);
  endtask

  // the preset value written in slot 11 of the round before the preset round is taken, one
  // written in slot 12 is not; a second arming write in slot 13 presets the next round too
  task automatic preset_value_timing();
    longint base;
    for (int k = 0; k < 2; k++) begin
      reg_access arm;
      reg_access late;
      longint u;
      longint p;
      longint old_value;
      longint new_value;
      old_value = 64'h0000_1234_0000_0000 + 64'(k) * 64'h1_0000;
      new_value = old_value + 64'h5000;
      single_now(wr(20'(CSH_TB_PRESET_LO), old_value[31:0], RowTimebase, "PRESET_LO"));
      single_now(wr(20'(CSH_TB_PRESET_HI), {16'd0, old_value[47:32]}, RowTimebase, "PRESET_HI"));
      u = next_in_slot(cycle + 6, 1);
      p = count_of_cycle(u) + 1;
      arm = wr(20'(CSH_TB_CTRL), 32'(CSH_TB_CTRL_PRESET), RowTimebase, "CTRL with PRESET");
      single(arm, u);
      late = wr(20'(CSH_TB_PRESET_LO), new_value[31:0], RowTimebase,
                k == 0 ? "PRESET_LO in slot 11" : "PRESET_LO in slot 12");
      single(late, cycle_at(p - 1, 11 + k));
      csh_round_map::add_preset(p, (k == 0) ? new_value : old_value);
      index_watch(p + 1, p, 0);
    end

    // a second arming write in slot 13 of the round before the preset round
    begin
      reg_access arm;
      reg_access again;
      reg_access value2;
      longint u;
      longint p;
      longint first_value;
      longint second_value;
      first_value = 64'h0000_0002_0000_0000;
      second_value = 64'h0000_0003_0000_0000;
      single_now(wr(20'(CSH_TB_PRESET_LO), first_value[31:0], RowTimebase, "PRESET_LO"));
      single_now(wr(20'(CSH_TB_PRESET_HI), {16'd0, first_value[47:32]}, RowTimebase, "PRESET_HI"));
      u = next_in_slot(cycle + 6, 3);
      p = count_of_cycle(u) + 1;
      arm = wr(20'(CSH_TB_CTRL), 32'(CSH_TB_CTRL_PRESET), RowTimebase, "CTRL with PRESET");
      single(arm, u);
      again = wr(20'(CSH_TB_CTRL), 32'(CSH_TB_CTRL_PRESET), RowTimebase, "second CTRL with PRESET in slot 13");
      single(again, cycle_at(p - 1, 13));
      value2 = wr(20'(CSH_TB_PRESET_HI), {16'd0, second_value[47:32]}, RowTimebase, "PRESET_HI in round P");
      single(value2, cycle_at(p, 6));
      csh_round_map::add_preset(p, first_value);
      csh_round_map::add_preset(p + 1, second_value);
      index_watch(p + 2, p, 0, 1'b1);
    end
  endtask

  // 1PPS: the first compare after PPS_EN, the rises, IRQ_PENDING and IRQ_OUT around the
  // interrupt pulse, a clearing write that meets the pulse, and irq_o after each write
  task automatic pps_and_irq();
    longint first_index;
    longint u;
    longint count;
    int pps_slot;
    int irq_seen;
    longint pulses[$];
    longint period;
    pps_slot = 5;
    period = 6;
    single_now(wr(20'(CSH_TB_PPS_SLOT), 32'(pps_slot), RowTimebase, "PPS_SLOT"));
    single_now(wr(20'(CSH_TB_PPS_WIDTH), 32'd1, RowTimebase, "PPS_WIDTH"));
    single_now(wr(20'(CSH_TB_PPS_PERIOD), 32'(period), RowTimebase, "PPS_PERIOD"));
    single_now(wr(csh_regs::irq_enable(), 32'h0000_0400, RowGlobal, "IRQ_ENABLE"));
    single_now(wr(csh_regs::irq_pending(), 32'hFFFF, RowGlobal, "IRQ_PENDING clear"));

    // PPS_EN written in slot 12 of the round before PPS_FIRST: that round has been passed
    u = next_in_slot(cycle + 80, 12);
    count = count_of_cycle(u);
    first_index = index_at(u) + 1;
    single_now(wr(20'(CSH_TB_PPS_FIRST_LO), first_index[31:0], RowTimebase, "PPS_FIRST_LO"));
    single_now(wr(20'(CSH_TB_PPS_FIRST_HI), {16'd0, first_index[47:32]}, RowTimebase, "PPS_FIRST_HI"));
    single(wr(20'(CSH_TB_CTRL), 32'(CSH_TB_CTRL_PPS_EN), RowTimebase, "CTRL with PPS_EN in slot 12"), u);
    env.wait_cycles(SLOTS * 20);
    check(pps_rise.size() == 0, $sformatf("pps_o rose %0d times for a first index already passed", pps_rise.size()));
    single_now(wr(20'(CSH_TB_CTRL), 32'd0, RowTimebase, "CTRL clear"));

    // PPS_EN in slot 11 and in slot 12 of the round two before: both fire at PPS_FIRST
    for (int k = 0; k < 2; k++) begin
      longint expected;
      int earlier_rises;
      u = next_in_slot(cycle + 80, 11 + k);
      count = count_of_cycle(u);
      first_index = index_at(u) + 1 + k;
      single_now(wr(20'(CSH_TB_PPS_FIRST_LO), first_index[31:0], RowTimebase, "PPS_FIRST_LO"));
      single_now(wr(20'(CSH_TB_PPS_FIRST_HI), {16'd0, first_index[47:32]}, RowTimebase, "PPS_FIRST_HI"));
      earlier_rises = pps_rise.size();
      single(wr(20'(CSH_TB_CTRL), 32'(CSH_TB_CTRL_PPS_EN), RowTimebase,
                k == 0 ? "CTRL with PPS_EN in slot 11" : "CTRL with PPS_EN in slot 12"), u);
      expected = cycle_at(count + 1 + k, pps_slot);
      env.wait_cycles(SLOTS * 4);
      check(pps_rise.size() > earlier_rises && pps_rise[earlier_rises] == expected,
            $sformatf("PPS_EN with U in slot %0d: first rise in cycle %0d, expected %0d", 11 + k,
                      (pps_rise.size() > earlier_rises) ? pps_rise[earlier_rises] : -1, expected));
      if (k == 1) begin
        pulses.push_back(expected);
        break;
      end
      single_now(wr(20'(CSH_TB_CTRL), 32'd0, RowTimebase, "CTRL clear"));
      env.wait_cycles(SLOTS * 8);
    end

    // every later rise comes PPS_PERIOD rounds after the one before; reads of IRQ_PENDING and
    // IRQ_OUT with U from one cycle before the source pulse to three after
    for (int k = 1; k <= 12; k++) begin
      longint p;
      int delta;
      reg_access pend;
      reg_access out;
      p = pulses[0] + longint'(k) * period * SLOTS;
      delta = (k - 1) % 4 - 1;
      single(wr(csh_regs::irq_pending(), 32'h400, RowGlobal, "IRQ_PENDING clear"), p - 3 * SLOTS);
      if (k % 2 == 1) begin
        pend = rd(20'(CSH_IRQ_PENDING), RowGlobal, "IRQ_PENDING at a pps pulse");
        single(pend, p + delta);
        check(pend.rdata[10] == (pend.u >= p + 1),
              $sformatf("IRQ_PENDING with U %0d cycles from the pps pulse reads bit 10 as %0d", pend.u - p,
                        pend.rdata[10]));
      end else begin
        out = rd(20'(CSH_IRQ_OUT), RowGlobal, "IRQ_OUT at a pps pulse");
        single(out, p + delta + 1);
        check(out.rdata[4] == (out.u >= p + 2),
              $sformatf("IRQ_OUT with U %0d cycles from the pps pulse reads bit 4 as %0d", out.u - p,
                        out.rdata[4]));
      end
    end

    // a clearing write with U in the pulse's cycle leaves the bit set, one a cycle later clears it
    for (int k = 0; k < 2; k++) begin
      longint p;
      reg_access clear;
      reg_access pend;
      p = pulses[0] + longint'(14 + 2 * k) * period * SLOTS;
      single(wr(csh_regs::irq_pending(), 32'h400, RowGlobal, "IRQ_PENDING clear"), p - 3 * SLOTS);
      clear = wr(csh_regs::irq_pending(), 32'h400, RowGlobal, "IRQ_PENDING clear at a pulse");
      single(clear, p + k);
      pend = rd(20'(CSH_IRQ_PENDING), RowGlobal, "IRQ_PENDING after a clear at a pulse");
      single_now(pend);
      check(pend.rdata[10] == (k == 0), $sformatf("IRQ_PENDING bit 10 reads %0d after a clearing write %0d cycles from the pulse",
                                                 pend.rdata[10], k));
    end
    single_now(wr(20'(CSH_TB_CTRL), 32'd0, RowTimebase, "CTRL clear"));
    env.wait_cycles(SLOTS * 2 * period);

    // the pin rises and falls of irq_o[4], against the pulses and the writes
    check(pps_rise.size() >= 18, $sformatf("only %0d pps rises", pps_rise.size()));
    for (int k = 1; k <= 16; k++) begin
      longint expected;
      expected = pulses[0] + longint'(k) * period * SLOTS;
      check(pps_rise.size() > k + 1 && pps_rise[k + 1] == expected,
            $sformatf("pps rise %0d in cycle %0d, expected %0d", k, (pps_rise.size() > k + 1) ? pps_rise[k + 1] : -1,
                      expected));
      foreach (irq_rise[4][j]) if (irq_rise[4][j] > expected - SLOTS && irq_rise[4][j] < expected + SLOTS) begin
        irq_seen++;
        check(irq_rise[4][j] == expected + 2, $sformatf("irq_o[4] rose %0d cycles after pps rise %0d",
                                                        irq_rise[4][j] - expected, k));
      end
    end

    check(irq_seen >= 12, $sformatf("irq_o[4] rose at only %0d pps pulses", irq_seen));

    // IRQ_SET, IRQ_ENABLE and clearing writes move irq_o from U + 2
    single_now(wr(csh_regs::irq_enable(), 32'h0, RowGlobal, "IRQ_ENABLE off"));
    single_now(wr(csh_regs::irq_pending(), 32'hFFFF, RowGlobal, "IRQ_PENDING clear"));
    for (int k = 0; k < 4; k++) begin
      reg_access a;
      int group;
      int rises;
      int falls;
      group = (k % 2 == 0) ? 0 : 4;
      rises = irq_rise[group].size();
      falls = irq_fall[group].size();
      single_now(wr(csh_regs::irq_enable(), (k % 2 == 0) ? 32'h1 : 32'h800, RowGlobal, "IRQ_ENABLE"));
      a = wr(20'(CSH_IRQ_SET), (k % 2 == 0) ? 32'h1 : 32'h800, RowGlobal, "IRQ_SET");
      single_now(a, k);
      env.wait_cycles(4);
      check(irq_rise[group].size() == rises + 1 && irq_rise[group][rises] == a.u + 2,
            $sformatf("irq_o[%0d] after IRQ_SET with U %0d rose in %0d", group, a.u,
                      (irq_rise[group].size() > rises) ? irq_rise[group][rises] : -1));
      a = wr(csh_regs::irq_enable(), 32'h0, RowGlobal, "IRQ_ENABLE off");
      single_now(a, k + 5);
      env.wait_cycles(4);
      check(irq_fall[group].size() == falls + 1 && irq_fall[group][falls] == a.u + 2,
            $sformatf("irq_o[%0d] after IRQ_ENABLE off with U %0d fell in %0d", group, a.u,
                      (irq_fall[group].size() > falls) ? irq_fall[group][falls] : -1));
      a = wr(csh_regs::irq_enable(), (k % 2 == 0) ? 32'h1 : 32'h800, RowGlobal, "IRQ_ENABLE on");
      single_now(a, k + 9);
      env.wait_cycles(4);
      check(irq_rise[group].size() == rises + 2 && irq_rise[group][rises + 1] == a.u + 2,
            $sformatf("irq_o[%0d] after IRQ_ENABLE on with U %0d rose in %0d", group, a.u,
                      (irq_rise[group].size() > rises + 1) ? irq_rise[group][rises + 1] : -1));
      a = wr(csh_regs::irq_pending(), 32'hFFFF, RowGlobal, "IRQ_PENDING clear");
      single_now(a, k + 2);
      env.wait_cycles(4);
      check(irq_fall[group].size() == falls + 2 && irq_fall[group][falls + 1] == a.u + 2,
            $sformatf("irq_o[%0d] after IRQ_PENDING clear with U %0d fell in %0d", group, a.u,
                      (irq_fall[group].size() > falls + 1) ? irq_fall[group][falls + 1] : -1));
      single_now(wr(csh_regs::irq_enable(), 32'h0, RowGlobal, "IRQ_ENABLE off"));
    end
  endtask

  // EPOCH_COUNT changes into slot 0 of each epoch round and a read samples U; the first
  // epoch follows from an EPOCH_EN write with U in slot 11 of the round before it
  task automatic epoch_count_reads();
    longint u;
    longint first;
    longint first_count;
    single_now(wr(20'(CSH_TB_EPOCH_PERIOD), 32'd3, RowTimebase, "EPOCH_PERIOD"));
    u = next_in_slot(cycle + 80, 11);
    first_count = count_of_cycle(u) + 1;
    first = index_at(u) + 1;
    single_now(wr(20'(CSH_TB_EPOCH_FIRST_LO), first[31:0], RowTimebase, "EPOCH_FIRST_LO"));
    single_now(wr(20'(CSH_TB_EPOCH_FIRST_HI), {16'd0, first[47:32]}, RowTimebase, "EPOCH_FIRST_HI"));
    single(wr(20'(CSH_TB_CTRL), 32'(CSH_TB_CTRL_EPOCH_EN), RowTimebase, "CTRL with EPOCH_EN in slot 11"), u);
    for (int k = 1; k <= 8; k++) begin
      reg_access a;
      longint epoch_start;
      longint expected;
      epoch_start = cycle_at(first_count + 3 * k, 0);
      a = rd(20'(CSH_TB_EPOCH_COUNT), RowTimebase, "EPOCH_COUNT at an epoch");
      single(a, epoch_start - 2 + (k % 4));
      expected = (a.u >= epoch_start) ? k : k - 1;
      check(longint'(a.rdata) == expected, $sformatf("EPOCH_COUNT with U %0d cycles from epoch %0d reads %0d",
                                                    a.u - epoch_start, k, a.rdata));
    end
    single_now(wr(20'(CSH_TB_CTRL), 32'd0, RowTimebase, "CTRL clear"));
  endtask

  // event marks raised in the middle of a cycle: stamped two cycles later with that cycle's
  // index and slot, and EVENT_STATUS counting the mark from the cycle after the stamp
  task automatic event_marks();
    longint stamps[$];
    for (int k = 0; k < 4; k++) begin
      longint rise_cycle;
      longint d;
      reg_access a;
      rise_cycle = next_in_slot(cycle + 30, (5 * k + 6) % SLOTS);
      d = rise_cycle + 2;
      stamps.push_back(d);
      a = rd(20'(CSH_TB_EVENT_STATUS), RowTimebase, "EVENT_STATUS at a mark");
      mark_at = rise_cycle;
      single(a, d - 1 + k);
      check(a.rdata[3:0] == ((a.u >= d + 1) ? 4'(k + 1) : 4'(k)),
            $sformatf("EVENT_STATUS with U %0d cycles from the stamp cycle reads %0d after %0d marks", a.u - d,
                      a.rdata[3:0], k));
      env.wait_cycles(8);
    end
    foreach (stamps[k]) begin
      reg_access lo;
      reg_access hi;
      lo = rd(20'(CSH_TB_EVENT_LO), RowTimebase, "EVENT_LO");
      single_now(lo);
      hi = rd(20'(CSH_TB_EVENT_HI), RowTimebase, "EVENT_HI");
      single_now(hi);
      check(longint'(lo.rdata) == (index_at(stamps[k]) & 64'hFFFF_FFFF) && hi.rdata[31] &&
            hi.rdata[19:16] == 4'(slot_of(stamps[k])) && longint'(hi.rdata[15:0]) == (index_at(stamps[k]) >> 32),
            $sformatf("event mark %0d reads %h %h, stamp cycle in round index %0d slot %0d", k, hi.rdata, lo.rdata,
                      index_at(stamps[k]), slot_of(stamps[k])));
    end
  endtask

  // CHAN_STATUS in S = U against the pass that starts an armed channel, from the twelfth
  // cycle after its head cycle; a code RAM read decided in C against a disable now
  task automatic channel_state();
    for (int k = 0; k < 8; k++) begin
      int c;
      longint start;
      longint head;
      reg_access a;
      c = 2 * k + 1;
      start = index_at(cycle) + 100;
      timed_commit(c, short_row(start));
      head = cycle_at(csh_round_map::count_of(start), c % SLOTS);
      a = rd(csh_regs::chan_status(c), RowStatus, "CHAN_STATUS at a start");
      single(a, head + 12 + (k % 4) - 2);
      begin
        logic [1:0] state;
        bit pending;
        state = (a.u >= head + 12) ? 2'd2 : 2'd1;
        pending = (a.u < head + 12);
        check(a.rdata[1:0] == state && a.rdata[16] == pending && a.rdata[15:8] == ((a.u >= head + 12) ? 8'd1 : 8'd0),
              $sformatf("CHAN_STATUS of channel %0d with U %0d cycles from the starting pass's head reads %h",
                        c, a.u - head, a.rdata));
      end
    end

    // disable now of a running channel, then a code RAM read decided before and after the
    // cycle from which the channel is idle
    for (int k = 0; k < 4; k++) begin
      int c;
      reg_access cmd;
      reg_access page;
      longint head;
      longint decide;
      c = 2 * k + 1;
      cmd = wr(csh_regs::commit(), 32'(c) | 32'h100, RowCommit, "COMMIT disable now", RESP_OKAY, c);
      single_now(cmd, k);
      // the lane took it in T = response - 2, and the channel's next head cycle carries it out
      head = cmd.first - 2 + 1;
      while (slot_of(head) != c % SLOTS) head++;
      decide = head + 7;
      page = rd(csh_regs::code_ram(c, 2), RowCodeRam, "code RAM read around a disable now",
                (k % 2 == 0) ? RESP_SLVERR : RESP_OKAY, c);
      single(page, decide - 1 + (k % 2));
      if (k % 2 == 0) check(page.rdata == 32'd0, "code RAM read answered SLVERR with data");
    end
    for (int k = 4; k < 8; k++) timed_commit(2 * k + 1, short_row(0), 1'b1);
  endtask

  // DUMPS_FORWARDED samples in U + 1 and counts a forward of cycle e from e + 1. A lone
  // tracking channel's dump is forwarded 13 cycles after the head cycle of the pass that
  // closes it (11 to the buffer, 1 to the offer, taken there, 1 to the forward). The closing
  // pass is taken as the pass of the dump's last sample, the one that ends the code period.
  task automatic dump_counter();
    int c;
    longint start;
    c = 10;
    start = index_at(cycle) + 100;
    timed_commit(c, short_row(start));
    // tracking from start + 256, one-period dumps at start + 512, start + 768, ...
    for (int k = 0; k < 6; k++) begin
      longint head;
      reg_access a;
      reg_access after;
      head = cycle_at(csh_round_map::count_of(start + 512 + 256 * (k + 1) - 1), c % SLOTS);
      a = rd(20'(CSH_DUMPS_FORWARDED), RowDump, "DUMPS_FORWARDED at a forward");
      single(a, head + 11 + k % 3);
      after = rd(20'(CSH_DUMPS_FORWARDED), RowDump, "DUMPS_FORWARDED after a forward");
      single(after, head + 40);
      check(a.rdata == after.rdata - ((a.u + 1 >= head + 14) ? 32'd0 : 32'd1),
            $sformatf("DUMPS_FORWARDED with U %0d cycles from the closing head reads %0d, %0d later",
                      a.u - head, a.rdata, after.rdata));
    end
    timed_commit(c, short_row(start), 1'b1);
  endtask

  // CLEAR_STATS of the dump manager clears the events up to U + 1, so the forward of a
  // closing pass (head + 13) is cleared from U = head + 12 and counted from U = head + 11.
  // That of the lock unit clears the events up to U, and a dump of invalid samples is
  // skipped two cycles after the lock unit takes it (head + 15), so it is cleared from
  // U = head + 15 and counted from U = head + 14.
  task automatic clear_stats();
    int c;
    longint start;
    c = 12;
    start = index_at(cycle) + 100;
    timed_commit(c, short_row(start));
    for (int k = 0; k < 4; k++) begin
      longint head;
      reg_access clear;
      reg_access count;
      bit cleared;
      head = cycle_at(csh_round_map::count_of(start + 512 + 256 * (k + 1) - 1), c % SLOTS);
      cleared = (k % 2 == 0);
      if (k < 2) begin
        clear = wr(20'(CSH_DUMP_CTRL), CSH_DUMP_CTRL_CLEAR_STATS, RowDump, "DUMP_CTRL CLEAR_STATS at a forward");
        single(clear, head + (cleared ? 12 : 11));
        count = rd(20'(CSH_DUMPS_FORWARDED), RowDump, "DUMPS_FORWARDED after CLEAR_STATS");
      end else begin
        clear = wr(csh_regs::lock_ctrl(), CSH_LOCK_CTRL_CLEAR_STATS | 32'h0305, RowLock,
                   "LOCK_CTRL CLEAR_STATS at a skipped dump");
        single(clear, head + (cleared ? 15 : 14));
        count = rd(20'(CSH_LOCK_SKIPPED), RowLock, "LOCK_SKIPPED after CLEAR_STATS");
      end
      single(count, head + 60);
      check(count.rdata == (cleared ? 32'd0 : 32'd1),
            $sformatf("%s with U %0d cycles from the closing head: %s reads %0d", clear.what, clear.u - head,
                      count.what, count.rdata));
    end
    timed_commit(c, short_row(start), 1'b1);
  endtask

  // the measurement ring decides each epoch's record in slot 0 of the epoch round, and a
  // record taken from U + 3 sees the new CTRL: ENABLE cleared with U three cycles before
  // that slot writes no record, and cleared with U two cycles before lets it be written
  task automatic ring_ctrl();
    longint first;
    longint period;
    reg_access a;
    logic [31:0] wr_before;
    period = 400;
    single_now(wr(csh_regs::ring(0, 'h14), 32'd0, RowRing, "ring 0 CTRL off"));
    single_now(wr(csh_regs::ring(0, 'h00), env.meas_ring.base[31:0], RowRing, "ring 0 BASE_LO"));
    single_now(wr(csh_regs::ring(0, 'h04), {24'd0, env.meas_ring.base[39:32]}, RowRing, "ring 0 BASE_HI"));
    single_now(wr(csh_regs::ring(0, 'h08), 32'(env.meas_ring.size_bytes), RowRing, "ring 0 SIZE"));
    single_now(wr(csh_regs::ring(0, 'h14), 32'd1, RowRing, "ring 0 CTRL on"));
    single_now(wr(20'(CSH_TB_EPOCH_PERIOD), 32'(period), RowTimebase, "EPOCH_PERIOD"));
    first = index_at(cycle) + 100;
    single_now(wr(20'(CSH_TB_EPOCH_FIRST_LO), first[31:0], RowTimebase, "EPOCH_FIRST_LO"));
    single_now(wr(20'(CSH_TB_EPOCH_FIRST_HI), {16'd0, first[47:32]}, RowTimebase, "EPOCH_FIRST_HI"));
    single_now(wr(20'(CSH_TB_CTRL), 32'(CSH_TB_CTRL_EPOCH_EN), RowTimebase, "CTRL with EPOCH_EN"));
    a = rd(csh_regs::ring(0, 'h0C), RowRing, "ring 0 WR");
    single(a, cycle_at(csh_round_map::count_of(first + period / 2), 0));
    wr_before = a.rdata;
    for (int k = 0; k < 4; k++) begin
      longint decide;
      reg_access after;
      bit written;
      decide = cycle_at(csh_round_map::count_of(first + period * (k + 1)), 0);
      written = (k % 2 == 1);
      a = wr(csh_regs::ring(0, 'h14), 32'd0, RowRing, "ring 0 CTRL off at an epoch");
      single(a, decide - (written ? 2 : 3));
      after = rd(csh_regs::ring(0, 'h0C), RowRing, "ring 0 WR after an epoch");
      single(after, decide + SLOTS * (period / 2));
      check((after.rdata != wr_before) == written,
            $sformatf("ring 0 CTRL cleared with U %0d cycles before slot 0 of epoch round %0d: WR %0d, before %0d",
                      decide - a.u, first + period * (k + 1), after.rdata, wr_before));
      wr_before = after.rdata;
      single_now(wr(csh_regs::ring(0, 'h14), 32'd1, RowRing, "ring 0 CTRL on"));
    end
    check(wr_before != 32'd0, "no measurement record was written");
    single_now(wr(20'(CSH_TB_CTRL), 32'd0, RowTimebase, "CTRL clear"));
  endtask

  // a ring of two measurement records holds one record and 8 bytes short of a second, so
  // the second epoch's record is admitted only when an RD write past the first reaches
  // the ring by its decision. A record taken in U + 2 or earlier sees the old RD, the
  // ring takes none in U + 3 and U + 4, and the decision moves to U + 5 and sees the new
  // one. U from one to four cycles before slot 0 of the epoch round is swept.
  task automatic ring_rd();
    longint first;
    longint period;
    int record_bytes;
    record_bytes = env.meas_ring.record_bytes;
    period = 400;
    single_now(wr(20'(CSH_TB_EPOCH_PERIOD), 32'(period), RowTimebase, "EPOCH_PERIOD"));
    first = index_at(cycle) + 100;
    single_now(wr(20'(CSH_TB_EPOCH_FIRST_LO), first[31:0], RowTimebase, "EPOCH_FIRST_LO"));
    single_now(wr(20'(CSH_TB_EPOCH_FIRST_HI), {16'd0, first[47:32]}, RowTimebase, "EPOCH_FIRST_HI"));
    single_now(wr(20'(CSH_TB_CTRL), 32'(CSH_TB_CTRL_EPOCH_EN), RowTimebase, "CTRL with EPOCH_EN"));
    for (int k = 0; k < 4; k++) begin
      longint one;
      longint two;
      reg_access a;
      reg_access wr_after;
      reg_access drops_before;
      reg_access drops_after;
      bit admitted;
      one = first + period * (2 * k + 1);
      two = one + period;
      admitted = (k >= 2);

      // an empty ring of two records, then the first record
      single(wr(csh_regs::ring(0, 'h14), 32'd0, RowRing, "ring 0 CTRL off"), cycle_at(csh_round_map::count_of(one - 50), 0));
      single_now(wr(csh_regs::ring(0, 'h08), 32'(2 * record_bytes), RowRing, "ring 0 SIZE of two records"));
      single_now(wr(csh_regs::ring(0, 'h14), 32'd1, RowRing, "ring 0 CTRL on"));
      a = rd(csh_regs::ring(0, 'h0C), RowRing, "ring 0 WR after one record");
      single(a, cycle_at(csh_round_map::count_of(one + period / 2), 0));
      check(a.rdata == 32'(record_bytes), $sformatf("ring 0 WR %0d after one record of %0d bytes", a.rdata,
                                                   record_bytes));
      drops_before = rd(csh_regs::ring(0, 'h1C), RowRing, "ring 0 DROPS");
      single_now(drops_before);

      // RD past the first record, with U 1 to 4 cycles before the second record's decision
      a = wr(csh_regs::ring(0, 'h10), 32'(record_bytes), RowRing, "ring 0 RD past the first record");
      single(a, cycle_at(csh_round_map::count_of(two), 0) - (k + 1));
      wr_after = rd(csh_regs::ring(0, 'h0C), RowRing, "ring 0 WR after the second epoch");
      single(wr_after, cycle_at(csh_round_map::count_of(two + period / 2), 0));
      drops_after = rd(csh_regs::ring(0, 'h1C), RowRing, "ring 0 DROPS after the second epoch");
      single_now(drops_after);
      check((wr_after.rdata == 32'd0) == admitted && (drops_after.rdata == drops_before.rdata + 1) == !admitted,
            $sformatf("ring 0 RD written with U %0d cycles before slot 0 of epoch round %0d: WR %0d, DROPS %0d to %0d",
                      k + 1, two, wr_after.rdata, drops_before.rdata, drops_after.rdata));
    end
    single_now(wr(20'(CSH_TB_CTRL), 32'd0, RowTimebase, "CTRL clear"));
  endtask

  initial begin
    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.watchdog_limit = 64'd3_000_000;
    slave_free = 0;
    last_was_write = 1'b0;
    timed = 0;
    late_launches = 0;

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(20);
    env.host.vif.bready <= 1'b1;
    env.host.vif.rready <= 1'b1;

    response_rows();
    $display("response rows: %0d accesses timed", timed);
    contention();
    $display("contention: %0d accesses timed", timed);
    index_reads(28);
    for (int s = 0; s < SLOTS; s++) begin
      longint now_index;
      longint value;
      now_index = index_at(cycle);
      // forward and backward by turns, one of them across the 2^48 wrap
      if (s == 6) value = Index48 - 1;
      else if (s % 2 == 0) value = now_index + 1000 + 37 * s;
      else value = now_index - 500 - 11 * s;
      preset_slot(s, value & Index48);
    end
    preset_value_timing();
    pps_and_irq();
    epoch_count_reads();
    event_marks();
    channel_state();
    dump_counter();
    clear_stats();
    ring_ctrl();
    ring_rd();
    $display("%0d accesses timed in all, %0d of them launched later than the cycle after their handshake",
             timed, late_launches);
    check(timed > 1000, $sformatf("only %0d accesses timed", timed));
    check(late_launches > 50, $sformatf("only %0d accesses waited for the slave", late_launches));
    finish_test();
    $finish;
  end
endmodule
