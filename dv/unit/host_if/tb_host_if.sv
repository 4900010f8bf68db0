`timescale 1ns / 1ps

module tb_host_if;
  import csh_pkg::*;

  parameter bit LargeBuild = 1'b1;
  parameter int unsigned Watchdog = 200000;

  localparam int unsigned NumBands = LargeBuild ? 3 : 2;
  localparam int unsigned NumLanes = LargeBuild ? 6 : 2;
  localparam int unsigned NumChannels = NumLanes * 14;
  localparam int unsigned Targets = 9;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam logic [1:0] DecErr = 2'b11;

  // target numbers as listed in the register map
  localparam int Timebase = 0;
  localparam int Band0 = 1;
  localparam int Ring = 4;
  localparam int Dump = 5;
  localparam int Lock = 6;
  localparam int Chan = 7;
  localparam int Loop = 8;
  localparam int MitB = 9;
  localparam int Local = -1;
  localparam int Unmapped = -2;

  logic clk;
  logic rst_n;

  logic        awvalid;
  logic        awready;
  logic [19:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        bvalid;
  logic        bready;
  logic [1:0]  bresp;
  logic        arvalid;
  logic        arready;
  logic [19:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [1:0]  rresp;

  reg_req_t [Targets-1:0] reg_req;
  reg_rsp_t [Targets-1:0] reg_rsp;
  irq_src_t               irq_src;
  logic [4:0]             irq;

  csh_host_if #(
    .NumBands (NumBands),
    .NumLanes (NumLanes)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .s_axil_awvalid_i (awvalid),
    .s_axil_awready_o (awready),
    .s_axil_awaddr_i  (awaddr),
    .s_axil_awprot_i  (3'b000),
    .s_axil_wvalid_i  (wvalid),
    .s_axil_wready_o  (wready),
    .s_axil_wdata_i   (wdata),
    .s_axil_wstrb_i   (wstrb),
    .s_axil_bvalid_o  (bvalid),
    .s_axil_bready_i  (bready),
    .s_axil_bresp_o   (bresp),
    .s_axil_arvalid_i (arvalid),
    .s_axil_arready_o (arready),
    .s_axil_araddr_i  (araddr),
    .s_axil_arprot_i  (3'b000),
    .s_axil_rvalid_o  (rvalid),
    .s_axil_rready_i  (rready),
    .s_axil_rdata_o   (rdata),
    .s_axil_rresp_o   (rresp),
    .reg_req_o        (reg_req),
    .reg_rsp_i        (reg_rsp),
    .irq_src_i        (irq_src),
    .irq_o            (irq)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  // reference decode, written from the register map
  function automatic int ref_target(input logic [19:0] a);
    int unsigned blk;
    blk = a >> 12;
    if (blk == 0) return Local;
    if (blk == 1) return Timebase;
    if (blk == 2) begin
      if (a < 20'h02000 + 20'h100 * NumBands) return Band0 + int'((a - 20'h02000) >> 8);
      return Unmapped;
    end
    if (blk == 3) begin
      if (a[11] && NumBands < 3) return Unmapped;
      return MitB + int'(a[11]);
    end
    if (blk == 4) return Ring;
    if (blk == 5) return Dump;
    if (blk == 6) return Lock;
    if (blk == 8) return Chan;
    if (a >= 20'h10000 && a < 20'h10000 + 20'h100 * NumChannels) return Chan;
    if (a >= 20'h20000 && a < 20'h20000 + 20'h200 * NumChannels) return Loop;
    if (a >= 20'h2F000 && a <= 20'h2FFFF) return Loop;
    return Unmapped;
  endfunction

  // unit models: the last word of every 256-byte block answers err, the word below it never
  // answers, and the two below that answer at the timeout limit
  logic [31:0] unit_mem[int];
  int          unit_log_target[$];
  logic [19:0] unit_log_addr[$];
  logic        unit_log_write[$];
  int          unit_delay_max = 6;
  int unsigned timeouts_seen = 0;

  function automatic logic [31:0] unit_default(input logic [19:0] a);
    return {12'hA5C, a} ^ 32'h1357_9BDF;
  endfunction

  for (genvar t = 0; t < Targets; t++) begin : g_unit
    initial begin
      reg_rsp[t] = '0;
      forever begin
        @(posedge clk);
        if (rst_n && reg_req[t].valid) begin
          reg_req_t held;
          int       delay;
          bit       hang;
          bit       fail;
          held = reg_req[t];
          hang = held.addr[7:2] == 6'h3E;
          fail = held.addr[7:2] == 6'h3F;
          unit_log_target.push_back(t);
          unit_log_addr.push_back(held.addr);
          unit_log_write.push_back(held.write);
          check(ref_target(held.addr) == t, $sformatf("address %05h reached target %0d", held.addr, t));
          check(held.addr[1:0] == 2'b00, "unit request aligned");
          check(!held.write || held.wstrb != 4'h0, "unit write has strobes");
          // 0x3D answers in the last cycle allowed, 0x3C one cycle too late
          if (hang) begin
            // valid in cycles U to U + 63, and the response from U + 64
            int unsigned valid_cycles;
            bit cut;
            valid_cycles = 1;
            cut = 1'b0;
            forever begin
              @(posedge clk);
              if (!rst_n) cut = 1'b1;
              if (!reg_req[t].valid || cut) break;
              check(!bvalid && !rvalid, "no response while a timed-out request is valid");
              valid_cycles++;
            end
            if (!cut) begin
              check(valid_cycles == 64 && (bvalid || rvalid), $sformatf(
                    "timed-out request valid for %0d cycles, response %0b in the cycle after",
                    valid_cycles, bvalid || rvalid));
              timeouts_seen++;
            end
            delay = 0;
          end else if (held.addr[7:2] == 6'h3D) delay = 62;
          else if (held.addr[7:2] == 6'h3C) delay = 63;
          else delay = $urandom_range(0, unit_delay_max);
          for (int i = 0; i < delay; i++) begin
            @(negedge clk);
            if (!reg_req[t].valid) break;
            check(reg_req[t] == held, "unit request held until answered");
          end
          @(negedge clk);
          if (reg_req[t].valid && !hang) begin
            reg_rsp[t].ready = 1'b1;
            reg_rsp[t].err   = fail;
            reg_rsp[t].rdata = '0;
            if (!held.write && !fail) begin
              reg_rsp[t].rdata = unit_mem.exists(held.addr) ? unit_mem[held.addr] : unit_default(held.addr);
            end else if (held.write && !fail) begin
              logic [31:0] old;
              old = unit_mem.exists(held.addr) ? unit_mem[held.addr] : unit_default(held.addr);
              for (int b = 0; b < 4; b++) begin
                if (held.wstrb[b]) old[8*b+:8] = held.wdata[8*b+:8];
              end
              unit_mem[held.addr] = old;
            end
            @(negedge clk);
            reg_rsp[t] = '0;
            // the request must be gone once it was answered
            @(posedge clk);
            check(!reg_req[t].valid, "request withdrawn after answer");
          end else if (hang) begin
            while (reg_req[t].valid) @(posedge clk);
          end
        end
      end
    end
  end

  // master channels
  int b_delay_max = 3;
  int r_delay_max = 3;

  task automatic send_aw(input logic [19:0] a, input int pre);
    repeat (pre) @(negedge clk);
    awvalid = 1'b1;
    awaddr  = a;
    do @(posedge clk); while (!awready);
    @(negedge clk);
    awvalid = 1'b0;
    awaddr  = 'x;
  endtask

  task automatic send_w(input logic [31:0] d, input logic [3:0] s, input int pre);
    repeat (pre) @(negedge clk);
    wvalid = 1'b1;
    wdata  = d;
    wstrb  = s;
    do @(posedge clk); while (!wready);
    @(negedge clk);
    wvalid = 1'b0;
    wdata  = 'x;
    wstrb  = 'x;
  endtask

  task automatic send_ar(input logic [19:0] a, input int pre);
    repeat (pre) @(negedge clk);
    arvalid = 1'b1;
    araddr  = a;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 'x;
  endtask

  task automatic take_b(output logic [1:0] resp);
    int hold_off;
    logic [1:0] first;
    bit seen;
    hold_off = $urandom_range(0, b_delay_max);
    seen = 1'b0;
    bready = 1'b0;
    forever begin
      @(posedge clk);
      if (bvalid) begin
        if (seen) check(bresp == first, "B response stable under backpressure");
        if (!seen) first = bresp;
        seen = 1'b1;
        if (bready) break;
        if (hold_off == 0) begin
          @(negedge clk);
          bready = 1'b1;
        end else begin
          hold_off--;
        end
      end
    end
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic take_r(output logic [1:0] resp, output logic [31:0] data);
    int hold_off;
    logic [33:0] first;
    bit seen;
    hold_off = $urandom_range(0, r_delay_max);
    seen = 1'b0;
    rready = 1'b0;
    forever begin
      @(posedge clk);
      if (rvalid) begin
        if (seen) check({rresp, rdata} == first, "R response stable under backpressure");
        if (!seen) first = {rresp, rdata};
        seen = 1'b1;
        if (rready) break;
        if (hold_off == 0) begin
          @(negedge clk);
          rready = 1'b1;
        end else begin
          hold_off--;
        end
      end
    end
    resp = rresp;
    data = rdata;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // order: 0 address first, 1 data first, 2 together, 3 random
  task automatic axi_write(input logic [19:0] a, input logic [31:0] d, input logic [3:0] s,
                           input int order, output logic [1:0] resp);
    int pre_aw;
    int pre_w;
    int kind;
    kind = order == 3 ? $urandom_range(0, 2) : order;
    case (kind)
      0: begin pre_aw = 0; pre_w = $urandom_range(1, 4); end
      1: begin pre_aw = $urandom_range(1, 4); pre_w = 0; end
      default: begin pre_aw = 0; pre_w = 0; end
    endcase
    fork
      send_aw(a, pre_aw);
      send_w(d, s, pre_w);
      take_b(resp);
    join
  endtask

  task automatic axi_read(input logic [19:0] a, output logic [1:0] resp, output logic [31:0] data);
    fork
      send_ar(a, 0);
      take_r(resp, data);
    join
  endtask

  // reference global registers
  localparam int unsigned IrqBits = 14;
  logic [31:0]        ref_scratch;
  logic [IrqBits-1:0] ref_pending;
  logic [IrqBits-1:0] ref_enable;
  int unsigned        ref_timeouts;

  function automatic logic [4:0] ref_groups(input logic [IrqBits-1:0] active);
    logic [4:0] g;
    g = '0;
    for (int s = 0; s < IrqBits; s++) begin
      if (active[s]) begin
        if (s <= 1) g[0] = 1'b1;
        else if (s <= 3) g[1] = 1'b1;
        else if (s == 4) g[2] = 1'b1;
        else if (s <= 9) g[3] = 1'b1;
        else g[4] = 1'b1;
      end
    end
    return g;
  endfunction

  function automatic logic [31:0] ref_build();
    int mac;
    int fft;
    mac = LargeBuild ? 1024 : 256;
    fft = LargeBuild ? 4 : 1;
    return (mac << 20) | (fft << 16) | (NumChannels << 8) | (NumLanes << 4) | NumBands;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] d,
                                        input logic [3:0] s);
    for (int b = 0; b < 4; b++) begin
      if (s[b]) old[8*b+:8] = d[8*b+:8];
    end
    return old;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] s);
    return {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
  endfunction

  // expected answer of one access made while no source pulses
  task automatic expect_write(input logic [19:0] a, input logic [31:0] d, input logic [3:0] s,
                              output logic [1:0] resp);
    int t;
    t = ref_target(a);
    resp = Okay;
    if (t == Unmapped) begin
      resp = DecErr;
    end else if (a[1:0] != 0) begin
      resp = SlvErr;
    end else if (s == 0) begin
      resp = Okay;
    end else if (t == Local) begin
      case (a[11:0])
        12'h00C: ref_scratch = merge(ref_scratch, d, s);
        12'h010: ref_pending = ref_pending & ~IrqBits'(d & strobe_mask(s));
        12'h014: ref_enable = IrqBits'(merge(32'(ref_enable), d, s));
        12'h01C: ref_pending = ref_pending | IrqBits'(d & strobe_mask(s));
        default: resp = SlvErr;
      endcase
    end else begin
      if (a[7:2] == 6'h3F) resp = SlvErr;
      if (a[7:2] == 6'h3E || a[7:2] == 6'h3C) begin
        resp = SlvErr;
        ref_timeouts++;
      end
    end
  endtask

  task automatic expect_read(input logic [19:0] a, output logic [1:0] resp, output logic [31:0] d);
    int t;
    t = ref_target(a);
    resp = Okay;
    d = '0;
    if (t == Unmapped) begin
      resp = DecErr;
    end else if (a[1:0] != 0) begin
      resp = SlvErr;
    end else if (t == Local) begin
      case (a[11:0])
        12'h000: d = 32'h4353_4847;
        12'h004: d = 32'h0001_0000;
        12'h008: d = ref_build();
        12'h00C: d = ref_scratch;
        12'h010: d = 32'(ref_pending);
        12'h014: d = 32'(ref_enable);
        12'h018: d = 32'(ref_pending & ref_enable);
        12'h020: d = 32'(ref_groups(ref_pending & ref_enable));
        12'h024: d = ref_timeouts;
        default: resp = SlvErr;
      endcase
    end else begin
      if (a[7:2] == 6'h3F) begin
        resp = SlvErr;
      end else if (a[7:2] == 6'h3E || a[7:2] == 6'h3C) begin
        resp = SlvErr;
        ref_timeouts++;
      end else begin
        d = unit_mem.exists(a) ? unit_mem[a] : unit_default(a);
      end
    end
  endtask

  task automatic do_write(input logic [19:0] a, input logic [31:0] d, input logic [3:0] s,
                          input int order, input string what);
    logic [1:0] got;
    logic [1:0] exp;
    expect_write(a, d, s, exp);
    axi_write(a, d, s, order, got);
    check(got == exp, $sformatf("%s: write %05h resp %0d, expected %0d", what, a, got, exp));
  endtask

  task automatic do_read(input logic [19:0] a, input string what);
    logic [1:0]  got;
    logic [31:0] data;
    logic [1:0]  exp;
    logic [31:0] exp_data;
    axi_read(a, got, data);
    expect_read(a, exp, exp_data);
    check(got == exp, $sformatf("%s: read %05h resp %0d, expected %0d", what, a, got, exp));
    check(data == exp_data, $sformatf("%s: read %05h data %08h, expected %08h", what, a, data,
                                      exp_data));
  endtask

  task automatic settle();
    repeat (4) @(negedge clk);
  endtask

  task automatic check_irq_out(input string what);
    settle();
    check(irq == ref_groups(ref_pending & ref_enable), $sformatf("%s: irq_o %05b", what, irq));
  endtask

  task automatic pulse_sources(input logic [IrqBits-1:0] bits);
    @(negedge clk);
    irq_src = irq_src_t'(bits);
    @(negedge clk);
    irq_src = '0;
    ref_pending |= bits;
  endtask

  // mapped and unmapped addresses for the window walk
  logic [19:0] decerr_addrs[$];
  logic [19:0] mapped_addrs[$];

  initial begin
    decerr_addrs = '{20'h02300, 20'h02FFC, 20'h09000,
                     20'h0A000, 20'h0F000, 20'h18000, 20'h1FFFC, 20'h30000, 20'h3FFFC,
                     20'h5FFFC, 20'h60000, 20'hFFFFC, 20'h10000 + 20'h100 * NumChannels,
                     20'h20000 + 20'h200 * NumChannels, 20'h40000 + 20'h400 * NumChannels,
                     20'h2EFFC};
    if (NumBands < 3) decerr_addrs.push_back(20'h02000 + 20'h100 * NumBands);
    if (NumBands < 3) decerr_addrs.push_back(20'h03800);
    if (NumBands < 3) decerr_addrs.push_back(20'h03FFC);
    if (NumChannels < 128) decerr_addrs.push_back(20'h17F00);
    mapped_addrs = '{20'h01000, 20'h01FF4, 20'h02000, 20'h04000, 20'h040C0, 20'h05010, 20'h06FF0,
                     20'h08000, 20'h08FF0, 20'h10000, 20'h10004,
                     20'h10000 + 20'h100 * (NumChannels - 1), 20'h20000,
                     20'h20000 + 20'h200 * (NumChannels - 1) + 20'h1F0, 20'h2F000, 20'h2FFF0};
    for (int b = 1; b < NumBands; b++) mapped_addrs.push_back(20'h02000 + 20'h100 * b + 20'h10);
  end

  logic [1:0]  resp;
  logic [31:0] data;

  function automatic bit no_request();
    for (int t = 0; t < Targets; t++) begin
      if (reg_req[t].valid !== 1'b0) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    // an edge on the reset, so a random start state is cleared before the first clock
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    irq_src = '0;
    bready = 1'b0;
    rready = 1'b0;
    ref_scratch = '0;
    ref_pending = '0;
    ref_enable = '0;
    ref_timeouts = 0;

    // nothing is taken in reset
    awvalid = 1'b1;
    awaddr = 20'h0000C;
    wvalid = 1'b1;
    wdata = 32'hDEAD_BEEF;
    wstrb = 4'hF;
    arvalid = 1'b1;
    araddr = 20'h00000;
    repeat (8) begin
      @(posedge clk);
      check(!awready && !wready && !arready, "no ready in reset");
      check(!bvalid && !rvalid, "no response in reset");
      check(no_request(), "no unit request in reset");
    end
    awvalid = 1'b0;
    wvalid = 1'b0;

    // a read presented in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        do @(posedge clk); while (!arready);
        @(negedge clk);
        arvalid = 1'b0;
      end
      take_r(resp, data);
    join
    check(resp == Okay && data == 32'h4353_4847, "ID read from the first cycle after reset");

    // a write presented in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    awvalid = 1'b1;
    awaddr = 20'h0000C;
    wvalid = 1'b1;
    wdata = 32'h1234_5678;
    wstrb = 4'hF;
    rst_n = 1'b1;
    fork
      begin
        do @(posedge clk); while (!awready);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        do @(posedge clk); while (!wready);
        @(negedge clk);
        wvalid = 1'b0;
      end
      take_b(resp);
    join
    check(resp == Okay, "SCRATCH write from the first cycle after reset");
    ref_scratch = 32'h1234_5678;
    do_read(20'h0000C, "scratch after first-cycle write");

    // global registers
    do_read(20'h00000, "ID");
    do_read(20'h00004, "VERSION");
    do_read(20'h00008, "BUILD");
    do_write(20'h0000C, 32'hCAFE_F00D, 4'hF, 0, "SCRATCH full");
    do_read(20'h0000C, "SCRATCH full");
    do_write(20'h0000C, 32'h1122_3344, 4'b0101, 1, "SCRATCH strobes");
    do_read(20'h0000C, "SCRATCH strobes");
    do_write(20'h0000C, 32'hFFFF_FFFF, 4'b0000, 2, "SCRATCH no strobe");
    do_read(20'h0000C, "SCRATCH unchanged by empty strobe");
    do_write(20'h00000, 32'h0, 4'hF, 2, "ID is read-only");
    do_write(20'h00008, 32'h0, 4'hF, 0, "BUILD is read-only");
    do_write(20'h00018, 32'h0, 4'hF, 1, "IRQ_STATUS is read-only");
    do_write(20'h00020, 32'h0, 4'hF, 1, "IRQ_OUT is read-only");
    do_write(20'h00024, 32'h0, 4'hF, 1, "REG_TIMEOUTS is read-only");
    do_read(20'h0001C, "IRQ_SET is write-only");
    do_read(20'h00028, "unused global offset");
    do_write(20'h00FFC, 32'h0, 4'hF, 0, "unused global offset");
    do_read(20'h0000D, "unaligned global");
    do_write(20'h0000E, 32'h0, 4'hF, 0, "unaligned global");
    do_write(20'h00000, 32'h0, 4'h0, 0, "strobe-free write to a read-only register");
    do_read(20'h00000, "ID after strobe-free write");

    // every unmapped region, both directions, aligned and not
    foreach (decerr_addrs[i]) begin
      do_read(decerr_addrs[i], "unmapped read");
      do_write(decerr_addrs[i], 32'h5A5A_0000 + i, 4'hF, 3, "unmapped write");
      do_read(decerr_addrs[i] | 20'h1, "unmapped unaligned read");
      do_write(decerr_addrs[i] | 20'h2, 32'h0, 4'hF, 3, "unmapped unaligned write");
    end

    // every unit window: write, read back, unaligned, unit error, strobe-free write
    foreach (mapped_addrs[i]) begin
      int log_count;
      do_write(mapped_addrs[i], $urandom, 4'hF, i % 3, "unit write");
      do_read(mapped_addrs[i], "unit read back");
      do_write(mapped_addrs[i], $urandom, 4'b0010, i % 3, "unit byte write");
      do_read(mapped_addrs[i], "unit byte read back");
      do_read(mapped_addrs[i] + 20'h2, "unit unaligned");
      do_write((mapped_addrs[i] & ~20'hFF) | 20'hFC, 32'h1, 4'hF, 2, "unit error write");
      do_read((mapped_addrs[i] & ~20'hFF) | 20'hFC, "unit error read");
      log_count = unit_log_target.size();
      do_write(mapped_addrs[i], 32'hFFFF_FFFF, 4'h0, 1, "unit strobe-free write");
      check(unit_log_target.size() == log_count, "strobe-free write not passed on");
      do_read(mapped_addrs[i], "unit after strobe-free write");
    end

    // timeouts, counted
    do_read(20'h040F8, "timeout read");
    do_write(20'h08EF8, 32'h1, 4'hF, 0, "timeout write");
    do_read(20'h10000 + 20'h3F8, "timeout read shadow row");
    do_read(20'h00024, "REG_TIMEOUTS after three");
    do_read(20'h010F4, "answer in the 64th cycle");
    do_write(20'h050F4, 32'h600D_0064, 4'hF, 1, "answer in the 64th cycle");
    do_read(20'h050F4, "written in the 64th cycle");
    do_read(20'h010F0, "answer in the 65th cycle");
    do_write(20'h060F0, 32'h0BAD_0065, 4'hF, 1, "answer in the 65th cycle");
    do_read(20'h00024, "REG_TIMEOUTS after five");
    do_read(20'h04000, "access after a timeout");

    // back-to-back with both responses held off, then without
    b_delay_max = 6;
    r_delay_max = 6;
    for (int i = 0; i < 200; i++) begin
      logic [19:0] a;
      a = mapped_addrs[$urandom_range(0, mapped_addrs.size() - 1)] + 20'(4 * $urandom_range(0, 3));
      if ($urandom_range(0, 1)) do_write(a, $urandom, 4'($urandom), 3, "random write");
      else do_read(a, "random read");
    end
    b_delay_max = 0;
    r_delay_max = 0;
    for (int i = 0; i < 100; i++) begin
      logic [19:0] a;
      a = mapped_addrs[$urandom_range(0, mapped_addrs.size() - 1)];
      do_write(a, $urandom, 4'hF, 2, "back-to-back write");
      do_read(a, "back-to-back read");
    end
    unit_delay_max = 0;
    for (int i = 0; i < 50; i++) begin
      do_write(20'h0000C, $urandom, 4'hF, 2, "fast unit write");
      do_read(20'h0000C, "fast local read");
      do_read(20'h05000 + 20'(4 * i), "fast unit read");
    end
    unit_delay_max = 6;

    // write and read streams at once; reads go to addresses that no write touches
    begin
      int n_reads;
      int n_writes;
      n_reads = 0;
      n_writes = 0;
      fork
        for (int i = 0; i < 60; i++) begin
          logic [19:0] a;
          logic [1:0] got;
          logic [1:0] exp;
          logic [31:0] d;
          a = 20'h06000 + 20'(8 * i);
          d = $urandom;
          expect_write(a, d, 4'hF, exp);
          axi_write(a, d, 4'hF, 3, got);
          check(got == exp, "stream write response");
          n_writes++;
        end
        for (int i = 0; i < 60; i++) begin
          logic [19:0] a;
          a = 20'h06800 + 20'(4 * i);
          do_read(a, "stream read");
          n_reads++;
        end
      join
      check(n_reads == 60 && n_writes == 60, "both streams finished");
    end

    // addresses and data sent ahead of the responses
    begin
      logic [19:0] pa[10];
      logic [31:0] pd[10];
      logic [1:0]  pr[10];
      for (int i = 0; i < 10; i++) begin
        pa[i] = (i % 2) ? 20'h0000C : 20'h08100 + 20'(4 * i);
        pd[i] = $urandom;
      end
      fork
        for (int i = 0; i < 10; i++) send_aw(pa[i], 0);
        for (int i = 0; i < 10; i++) send_w(pd[i], 4'hF, $urandom_range(0, 2));
        for (int i = 0; i < 10; i++) take_b(pr[i]);
      join
      for (int i = 0; i < 10; i++) begin
        logic [1:0] exp;
        expect_write(pa[i], pd[i], 4'hF, exp);
        check(pr[i] == exp, "pipelined write response");
      end
      for (int i = 0; i < 10; i++) do_read(pa[i], "pipelined write read back");
      fork
        for (int i = 0; i < 10; i++) send_ar(pa[i], 0);
        for (int i = 0; i < 10; i++) begin
          logic [1:0] exp;
          logic [31:0] exp_data;
          take_r(pr[i], pd[i]);
          expect_read(pa[i], exp, exp_data);
          check(pr[i] == exp && pd[i] == exp_data, "pipelined read");
        end
      join
    end

    // a write and a read pending together: the other kind than the last access goes first
    do_read(20'h00000, "make the last access a read");
    ref_scratch = 32'h0BAD_0001;
    fork
      send_aw(20'h0000C, 0);
      send_w(32'h0BAD_0001, 4'hF, 0);
      send_ar(20'h0000C, 0);
      take_b(resp);
      take_r(resp, data);
    join
    check(data == 32'h0BAD_0001, "after a read, the write goes first");
    do_write(20'h0000C, 32'h0BAD_0002, 4'hF, 0, "make the last access a write");
    fork
      send_aw(20'h0000C, 0);
      send_w(32'h0BAD_0003, 4'hF, 0);
      send_ar(20'h0000C, 0);
      take_b(resp);
      take_r(resp, data);
    join
    check(data == 32'h0BAD_0002, "after a write, the read goes first");
    ref_scratch = 32'h0BAD_0003;
    do_read(20'h0000C, "scratch after the pair");
    do_write(20'h05104, 32'h0, 4'hF, 0, "make the last access a unit write");
    begin
      int first;
      first = unit_log_target.size();
      fork
        send_aw(20'h05100, 0);
        send_w(32'h7777_0000, 4'hF, 0);
        send_ar(20'h06100, 0);
        take_b(resp);
        take_r(resp, data);
      join
      unit_mem[20'h05100] = 32'h7777_0000;
      check(unit_log_target.size() == first + 2, "pair reached the units");
      check(unit_log_write[first] == 1'b0 && unit_log_target[first] == Lock,
            "after a write, the unit read goes first");
    end

    // interrupts
    do_write(20'h00014, 32'h0000_3FFF, 4'hF, 0, "enable all");
    check_irq_out("enabled, none pending");
    for (int s = 0; s < IrqBits; s++) begin
      pulse_sources(IrqBits'(1) << s);
      check_irq_out($sformatf("source %0d", s));
      do_read(20'h00010, "pending after source");
      do_read(20'h00018, "status after source");
      do_read(20'h00020, "IRQ_OUT after source");
      do_write(20'h00010, 32'(1) << s, 4'hF, 2, "clear source");
      check_irq_out($sformatf("source %0d cleared", s));
    end
    do_write(20'h00014, 32'h0000_0000, 4'hF, 0, "disable all");
    pulse_sources(14'h2AAA);
    check_irq_out("pending but disabled");
    do_read(20'h00010, "pending while disabled");
    do_read(20'h00018, "status while disabled");
    do_write(20'h00014, 32'h0000_0F0F, 4'b0001, 0, "enable low byte");
    check_irq_out("low byte enabled");
    do_read(20'h00018, "status low byte");
    do_write(20'h00014, 32'h0000_3F00, 4'b0010, 1, "enable high byte");
    check_irq_out("high byte enabled");
    do_write(20'h00010, 32'h0000_FFFF, 4'b0001, 2, "clear low byte only");
    check_irq_out("low byte cleared");
    do_read(20'h00010, "pending after byte clear");
    do_write(20'h0001C, 32'h0000_0155, 4'hF, 0, "set from software");
    check_irq_out("software set");
    do_read(20'h00010, "pending after set");
    do_write(20'h0001C, 32'h0000_3FFF, 4'b0010, 1, "set high byte");
    check_irq_out("software set high byte");
    do_read(20'h00010, "pending after high-byte set");

    // a source pulse in the same cycle as its clearing write keeps the bit
    for (int s = 0; s < IrqBits; s += 3) begin
      fork
        do_write(20'h00010, 32'h0000_3FFF, 4'hF, 0, "clear all during a pulse");
        begin
          @(negedge clk iff dut.local_access);
          irq_src = irq_src_t'(IrqBits'(1) << s);
          @(negedge clk);
          irq_src = '0;
        end
      join
      ref_pending = IrqBits'(1) << s;
      do_read(20'h00010, $sformatf("pulse on bit %0d beats the clear", s));
      check_irq_out("after collision");
      do_write(20'h00010, 32'h0000_3FFF, 4'hF, 0, "clear all");
    end

    // a pulse the cycle after the clear sets the bit again
    fork
      do_write(20'h00010, 32'h0000_3FFF, 4'hF, 0, "clear before a pulse");
      begin
        @(negedge clk iff dut.local_access);
        @(negedge clk);
        irq_src = irq_src_t'(14'h0001);
        @(negedge clk);
        irq_src = '0;
      end
    join
    ref_pending = 14'h0001;
    do_read(20'h00010, "pulse after clear");
    do_write(20'h00010, 32'h0000_3FFF, 4'hF, 0, "clear all");
    do_read(20'h00010, "all clear");
    check_irq_out("all clear");

    // reset in the middle of an access
    fork
      begin
        send_aw(20'h020F8, 0);
      end
      begin
        send_w(32'h0, 4'hF, 0);
      end
      begin
        repeat (10) @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        check(!bvalid && no_request(), "reset drops the access");
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    ref_scratch = '0;
    ref_pending = '0;
    ref_enable = '0;
    ref_timeouts = 0;
    repeat (3) @(negedge clk);
    check(!bvalid, "no response for the access cut by reset");
    do_read(20'h0000C, "scratch after reset");
    do_read(20'h00024, "timeouts after reset");
    do_read(20'h00014, "enable after reset");

    settle();
    check(timeouts_seen >= 3, $sformatf("%0d timed-out requests timed", timeouts_seen));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
