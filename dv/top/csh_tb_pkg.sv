package csh_tb_pkg;
  import csh_pkg::*;
  import csh_tb_regs_pkg::*;
  import csh_model_pkg::*;

  localparam real CORE_PERIOD_NS = 1.0e3 / 572.88;
  localparam real SAMPLE_PERIOD_NS = 14.0 * CORE_PERIOD_NS;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // core cycles since time zero, kept by the testbench top
  longint cycle;
  // cycle of slot 0 of round 0 after the last core reset
  longint round0_cycle;
  bit     core_up;

  int     errors;
  int     checks;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // the closing lines of every test
  function automatic void finish_test();
    if (checks == 0) fail("no check ran");
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $display("TEST PASSED");
  endfunction

  // round index of the current cycle, through the presets of the time base
  function automatic longint round_now();
    return csh_round_map::index_of((cycle - round0_cycle) / longint'(SLOTS));
  endfunction

  function automatic longint cycle_of_round(longint r);
    return round0_cycle + csh_round_map::count_of(r) * longint'(SLOTS);
  endfunction

  // round index of a cycle counted from slot 0 of round 0
  function automatic longint round_of_cycle(longint c);
    return csh_round_map::index_of(c / longint'(SLOTS));
  endfunction

  // register addresses, from the package generated from the register header
  class csh_regs;
    // lock and C/N0
    static function logic [19:0] lock_ctrl();
      return 20'(CSH_LOCK_CTRL);
    endfunction
    static function logic [19:0] cn0_thresh();
      return 20'(CSH_CN0_THRESH);
    endfunction
    static function logic [19:0] lock_status(int c);
      return 20'(CSH_LOCK_STATUS(c));
    endfunction
    static function logic [19:0] lock_updates();
      return 20'(CSH_LOCK_UPDATES);
    endfunction

    // loop engine
    static function logic [19:0] loop_ctrl(int c);
      return 20'(CSH_LOOP_CTRL(c));
    endfunction
    static function logic [19:0] loop_aid(int c);
      return 20'(CSH_LOOP_AID(c));
    endfunction
    static function logic [19:0] loop_nom(int c);
      return 20'(CSH_LOOP_NOM(c));
    endfunction
    static function logic [19:0] loop_coef(int c, int s, int j);
      return 20'(CSH_LOOP_COEF(c, s, j));
    endfunction
    static function logic [19:0] loop_updates();
      return 20'(CSH_LOOP_UPDATES);
    endfunction
    static function logic [19:0] loop_late_count();
      return 20'(CSH_LOOP_LATE_COUNT);
    endfunction
    static function logic [19:0] loop_jumps();
      return 20'(CSH_LOOP_JUMPS);
    endfunction

    // global registers and interrupts
    static function logic [19:0] id();
      return 20'(CSH_ID);
    endfunction
    static function logic [19:0] build();
      return 20'(CSH_BUILD);
    endfunction
    static function logic [19:0] scratch();
      return 20'(CSH_SCRATCH);
    endfunction
    static function logic [19:0] irq_pending();
      return 20'(CSH_IRQ_PENDING);
    endfunction
    static function logic [19:0] irq_enable();
      return 20'(CSH_IRQ_ENABLE);
    endfunction

    // time base
    static function logic [19:0] tb_index();
      return 20'(CSH_TB_INDEX_LO);
    endfunction
    static function logic [19:0] tb_ctrl();
      return 20'(CSH_TB_CTRL);
    endfunction
    static function logic [19:0] epoch_first();
      return 20'(CSH_TB_EPOCH_FIRST_LO);
    endfunction
    static function logic [19:0] epoch_period();
      return 20'(CSH_TB_EPOCH_PERIOD);
    endfunction
    static function logic [19:0] epoch_count();
      return 20'(CSH_TB_EPOCH_COUNT);
    endfunction

    // band interfaces
    static function logic [19:0] band_status(int b);
      return 20'(CSH_BAND_STATUS(b));
    endfunction
    static function logic [19:0] band_fault_count(int b);
      return 20'(CSH_BAND_FAULT_COUNT(b));
    endfunction
    static function logic [19:0] band_requant(int b);
      return 20'(CSH_BAND_REQUANT(b));
    endfunction
    static function logic [19:0] band_start(int b);
      return 20'(CSH_BAND_START_LO(b));
    endfunction

    // ring DMA, ring 0 measurement, 1 prompt
    static function logic [19:0] ring(int r, int offset);
      return 20'(CSH_RING_BASE_LO(r) + 32'(offset));
    endfunction
    static function logic [19:0] meas_skips();
      return 20'(CSH_RING_MEAS_SKIPS);
    endfunction

    // channel manager
    static function logic [19:0] commit();
      return 20'(CSH_COMMIT);
    endfunction
    static function logic [19:0] chan_status(int c);
      return 20'(CSH_CHAN_STATUS(c));
    endfunction
    static function logic [19:0] slew(int c, bit carrier);
      return 20'(carrier ? CSH_CARR_SLEW(c) : CSH_CODE_SLEW(c));
    endfunction
    static function logic [19:0] discarded();
      return 20'(CSH_DISCARDED);
    endfunction
    static function logic [19:0] late_update();
      return 20'(CSH_LATE_UPDATE);
    endfunction
    static function logic [19:0] refused();
      return 20'(CSH_REFUSED);
    endfunction

    // shadow rows
    static function logic [19:0] shadow(int c, int word);
      return 20'(CSH_WIN_SHADOW(c) + 32'(4 * word));
    endfunction

    // code RAM page of a channel
    static function logic [19:0] code_ram(int c, int word);
      return 20'h40000 + 20'(32'h400 * c + 4 * word);
    endfunction

    // mitigation of band b (1 for B, 2 for C)
    static function logic [19:0] mitigation(int b, int offset);
      return 20'h03000 + 20'(32'h800 * (b - 1) + offset);
    endfunction
  endclass

  class csh_rand_delay;
    int unsigned max_delay;
    int unsigned busy_pct;

    function new(int unsigned max_delay_cycles, int unsigned percent);
      max_delay = max_delay_cycles;
      busy_pct = percent;
    endfunction

    function int unsigned pick();
      if (max_delay == 0 || $urandom_range(99) >= busy_pct) return 0;
      return $urandom_range(max_delay, 1);
    endfunction
  endclass

  class csh_axil_master;
    virtual csh_axil_if vif;
    semaphore           lock;
    csh_rand_delay      delay;
    longint             last_hs_cycle;
    longint             last_resp_cycle;
    int                 timeout;

    function new(virtual csh_axil_if axil);
      vif = axil;
      lock = new(1);
      delay = new(3, 40);
      timeout = 2000;
    endfunction

    task automatic idle();
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.bready <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.rready <= 1'b0;
      vif.awaddr <= '0;
      vif.araddr <= '0;
      vif.wdata <= '0;
      vif.wstrb <= '0;
    endtask

    task automatic wait_cycles(int n);
      repeat (n) @(posedge vif.clk);
    endtask

    task automatic write(logic [19:0] addr, logic [31:0] data, output logic [1:0] resp,
                         input logic [3:0] strb = 4'hF, input bit no_delay = 1'b0);
      int aw_wait;
      int w_wait;
      bit aw_done;
      bit w_done;
      int guard;
      lock.get(1);
      aw_wait = no_delay ? 0 : delay.pick();
      w_wait = no_delay ? 0 : delay.pick();
      aw_done = 1'b0;
      w_done = 1'b0;
      guard = 0;
      while (!(aw_done && w_done)) begin
        if (!aw_done && aw_wait == 0) begin
          vif.awvalid <= 1'b1;
          vif.awaddr <= addr;
        end
        if (!w_done && w_wait == 0) begin
          vif.wvalid <= 1'b1;
          vif.wdata <= data;
          vif.wstrb <= strb;
        end
        @(posedge vif.clk);
        if (vif.awvalid && vif.awready) begin
          aw_done = 1'b1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wvalid && vif.wready) begin
          w_done = 1'b1;
          vif.wvalid <= 1'b0;
        end
        if (aw_wait > 0) aw_wait--;
        if (w_wait > 0) w_wait--;
        if (++guard > timeout) $fatal(1, "axil write to %h not accepted", addr);
      end
      last_hs_cycle = cycle;
      repeat (no_delay ? 0 : delay.pick()) @(posedge vif.clk);
      vif.bready <= 1'b1;
      guard = 0;
      do begin
        @(posedge vif.clk);
        if (++guard > timeout) $fatal(1, "axil write to %h got no response", addr);
      end while (!vif.bvalid);
      resp = vif.bresp;
      last_resp_cycle = cycle;
      vif.bready <= 1'b0;
      lock.put(1);
    endtask

    task automatic read(logic [19:0] addr, output logic [31:0] data, output logic [1:0] resp,
                        input bit no_delay = 1'b0);
      int guard;
      lock.get(1);
      repeat (no_delay ? 0 : delay.pick()) @(posedge vif.clk);
      vif.arvalid <= 1'b1;
      vif.araddr <= addr;
      guard = 0;
      do begin
        @(posedge vif.clk);
        if (++guard > timeout) $fatal(1, "axil read of %h not accepted", addr);
      end while (!vif.arready);
      vif.arvalid <= 1'b0;
      repeat (no_delay ? 0 : delay.pick()) @(posedge vif.clk);
      vif.rready <= 1'b1;
      guard = 0;
      do begin
        @(posedge vif.clk);
        if (++guard > timeout) $fatal(1, "axil read of %h got no data", addr);
      end while (!vif.rvalid);
      data = vif.rdata;
      resp = vif.rresp;
      vif.rready <= 1'b0;
      lock.put(1);
    endtask

    task automatic write_ok(logic [19:0] addr, logic [31:0] data);
      logic [1:0] resp;
      write(addr, data, resp);
      check(resp == RESP_OKAY, $sformatf("write %h = %h answered %0d", addr, data, resp));
    endtask

    task automatic read_ok(logic [19:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      read(addr, data, resp);
      check(resp == RESP_OKAY, $sformatf("read %h answered %0d", addr, resp));
    endtask

    // 48-bit value, low word first
    task automatic read48(logic [19:0] addr, output longint value);
      logic [31:0] low;
      logic [31:0] high;
      read_ok(addr, low);
      read_ok(addr + 20'd4, high);
      value = {16'd0, high[15:0], low};
    endtask
  endclass

  // an error response for writes that start inside [lo, hi]
  typedef struct {
    longint     lo;
    longint     hi;
    logic [1:0] resp;
  } err_range_t;

  typedef struct {
    longint     addr;
    int         len;
    longint     hs_cycle;
  } aw_beat_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
    bit          last;
  } w_beat_t;

  class csh_axi_mem;
    virtual csh_axi_wr_if vif;
    logic [63:0]          mem[longint];
    csh_rand_delay        aw_delay;
    csh_rand_delay        w_delay;
    csh_rand_delay        b_delay;
    // holds AWREADY and WREADY low while set
    bit                   stall;
    err_range_t           err_ranges[$];
    aw_beat_t             aw_q[$];
    w_beat_t              w_q[$];
    logic [1:0]           b_q[$];
    int                   bursts;
    int                   beats;
    int                   errors_sent;
    int                   outstanding_max;

    function new(virtual csh_axi_wr_if axi);
      vif = axi;
      aw_delay = new(4, 30);
      w_delay = new(3, 30);
      b_delay = new(8, 50);
    endfunction

    function void add_error(longint lo, longint hi, logic [1:0] resp);
      err_range_t e;
      e.lo = lo;
      e.hi = hi;
      e.resp = resp;
      err_ranges.push_back(e);
    endfunction

    function void clear_errors();
      err_ranges.delete();
    endfunction

    function logic [63:0] read64(longint addr);
      longint word;
      word = addr >>> 3;
      if (mem.exists(word)) return mem[word];
      return 64'hDEAD_BEEF_DEAD_BEEF;
    endfunction

    function void flush();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
    endfunction

    task automatic run();
      vif.awready <= 1'b0;
      vif.wready <= 1'b0;
      vif.bvalid <= 1'b0;
      vif.bid <= '0;
      vif.bresp <= '0;
      fork
        aw_loop();
        w_loop();
        b_loop();
        burst_loop();
      join_none
    endtask

    task automatic aw_loop();
      forever begin
        int wait_cycles;
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          vif.awready <= 1'b0;
          continue;
        end
        if (vif.awvalid && vif.awready) begin
          aw_beat_t a;
          longint last_byte;
          a.addr = longint'(vif.awaddr);
          a.len = int'(vif.awlen) + 1;
          a.hs_cycle = cycle;
          check(vif.awlen <= 8'd15, $sformatf("axi: awlen %0d above 15", vif.awlen));
          check(vif.awsize == 3'd3, $sformatf("axi: awsize %0d", vif.awsize));
          check(vif.awburst == 2'b01, "axi: burst is not INCR");
          check(vif.awid == '0, "axi: awid is not 0");
          check(vif.awcache == 4'b0011, "axi: awcache is not 0011");
          check(vif.awprot == 3'b000, "axi: awprot is not 000");
          check(a.addr[2:0] == 3'd0, $sformatf("axi: address %h not 8-byte aligned", a.addr));
          last_byte = a.addr + 8 * a.len - 1;
          check((a.addr >> 12) == (last_byte >> 12),
                $sformatf("axi: burst at %h of %0d beats crosses 4 KiB", a.addr, a.len));
          aw_q.push_back(a);
        end
        wait_cycles = aw_delay.pick();
        vif.awready <= (wait_cycles == 0) && !stall;
      end
    endtask

    task automatic w_loop();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          vif.wready <= 1'b0;
          continue;
        end
        if (vif.wvalid && vif.wready) begin
          w_beat_t w;
          w.data = vif.wdata;
          w.strb = vif.wstrb;
          w.last = vif.wlast;
          check(w.strb == 8'hFF, "axi: wstrb is not all ones");
          w_q.push_back(w);
        end
        vif.wready <= (w_delay.pick() == 0) && !stall;
      end
    endtask

    // matches beats to bursts in order and writes memory
    task automatic burst_loop();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          flush();
          continue;
        end
        while (aw_q.size() > 0 && w_q.size() >= aw_q[0].len) begin
          aw_beat_t a;
          logic [1:0] resp;
          a = aw_q.pop_front();
          resp = RESP_OKAY;
          foreach (err_ranges[e]) begin
            if (a.addr >= err_ranges[e].lo && a.addr <= err_ranges[e].hi) resp = err_ranges[e].resp;
          end
          for (int k = 0; k < a.len; k++) begin
            w_beat_t w;
            w = w_q.pop_front();
            check(w.last == (k == a.len - 1),
                  $sformatf("axi: wlast %0d on beat %0d of %0d at %h", w.last, k, a.len, a.addr));
            if (resp == RESP_OKAY) mem[(a.addr >>> 3) + k] = w.data;
          end
          bursts++;
          beats += a.len;
          if (resp != RESP_OKAY) errors_sent++;
          b_q.push_back(resp);
        end
        if (b_q.size() > outstanding_max) outstanding_max = b_q.size();
      end
    endtask

    task automatic b_loop();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          vif.bvalid <= 1'b0;
          continue;
        end
        if (vif.bvalid && vif.bready) vif.bvalid <= 1'b0;
        if ((!vif.bvalid || vif.bready) && b_q.size() > 0 && b_delay.pick() == 0) begin
          vif.bvalid <= 1'b1;
          vif.bresp <= b_q.pop_front();
          vif.bid <= '0;
        end
      end
    endtask
  endclass

  class csh_band_driver;
    virtual csh_band_io vif;
    int                 band;
    byte                data[];
    real                period_ns;
    real                phase_ns;
    real                ppm;
    longint             file_pos;
    bit                 running;
    longint             seg_start[$];
    longint             edges;
    longint             written;
    int                 gap_every;
    bit                 skip[longint];
    // a front end whose gain follows band_agc_o, from a file of its input
    bit                 agc_loop;
    shortint            wide[];
    real                db_per_step;
    csh_band_map        mirror;
    int                 agc_seen[$];
    longint             start_edge;
    // Rising edges hold_first to hold_first + hold_count - 1 of the clock's grid are left
    // out, and each of grid edges extra_first to extra_first + extra_count - 1 is followed
    // by one more clock pulse 10 core cycles after it, so the band falls behind or runs
    // ahead of the core. The clock keeps its phase. With keep_rises set, the core cycle of
    // every rising edge and the file position of the sample it takes are kept.
    longint             grid;
    longint             rising;
    longint             hold_first;
    longint             hold_count;
    longint             extra_first;
    longint             extra_count;
    bit                 keep_rises;
    longint             rise_cycle[$];
    longint             rise_pos[$];
    bit                 rise_extra[$];

    function new(virtual csh_band_io io, int b);
      vif = io;
      band = b;
      ppm = 0.0;
      phase_ns = 3.1 + 7.3 * b;
      grid = 0;
      rising = 0;
      hold_first = -1;
      hold_count = 0;
      extra_first = -1;
      extra_count = 0;
      keep_rises = 1'b0;
      file_pos = 0;
      running = 1'b0;
      gap_every = 0;
    endfunction

    function void load(string path);
      read_bytes(path, data);
    endfunction

    task automatic clock();
      real t0;
      real half;
      longint n;
      vif.clk = 1'b0;
      half = 0.5 * SAMPLE_PERIOD_NS * (1.0 - ppm * 1.0e-6);
      t0 = phase_ns;
      n = 0;
      forever begin
        real next;
        bit held;
        next = t0 + n * half;
        if (next > $realtime) #(next - $realtime);
        grid = n / 2;
        held = hold_first >= 0 && grid >= hold_first && grid < hold_first + hold_count;
        if (!n[0] && !held) rise(1'b0);
        vif.clk = (n[0] || held) ? 1'b0 : 1'b1;
        if (n[0] && !held && extra_first >= 0 && grid >= extra_first &&
            grid < extra_first + extra_count) begin
          #(3.0 * CORE_PERIOD_NS);
          rise(1'b1);
          vif.clk = 1'b1;
          #(2.0 * CORE_PERIOD_NS);
          vif.clk = 1'b0;
        end
        n++;
      end
    endtask

    function void rise(bit extra);
      if (keep_rises) begin
        rise_cycle.push_back(cycle);
        rise_pos.push_back(vif.valid ? file_pos - 1 : -1);
        rise_extra.push_back(extra);
      end
      rising++;
    endfunction

    // starts writing from the current file position; the position is kept for the model
    function void start();
      seg_start.push_back(file_pos);
      running = 1'b1;
      start_edge = edges;
    endfunction

    function void stop();
      running = 1'b0;
    endfunction

    // input before the gain, 16-bit little-endian in 1/16 LSB
    function void load_wide(string path);
      byte bytes[];
      read_bytes(path, bytes);
      wide = new[bytes.size() / 2];
      foreach (wide[k]) wide[k] = {bytes[2*k+1], bytes[2*k]};
    endfunction

    static function byte converter(real x);
      real r;
      r = (x >= 0.0) ? $floor(x + 0.5) : -$floor(-x + 0.5);
      if (r > 127.0) r = 127.0;
      if (r < -128.0) r = -128.0;
      return byte'(int'(r));
    endfunction

    // the sample at pos under the gain asked for now; the model reads the same bytes
    function void apply_gain(longint pos);
      real gain;
      gain = $pow(10.0, (real'(int'(vif.agc)) - 32.0) * db_per_step / 20.0) / 16.0;
      data[2*pos] = converter(real'(wide[2*pos]) * gain);
      data[2*pos+1] = converter(real'(wide[2*pos+1]) * gain);
      mirror.data[2*pos] = data[2*pos];
      mirror.data[2*pos+1] = data[2*pos+1];
    endfunction

    task automatic drive();
      vif.valid <= 1'b0;
      vif.i <= '0;
      vif.q <= '0;
      forever begin
        @(negedge vif.clk);
        edges++;
        // the word is sent again a few band clocks after a start, so the first 40 are not seen
        if (running && edges - start_edge > 40 &&
            (agc_seen.size() == 0 || int'(vif.agc) != agc_seen[$])) agc_seen.push_back(int'(vif.agc));
        if (agc_loop && running && vif.rst_n && file_pos < data.size() / 2) apply_gain(file_pos);
        if (running && vif.rst_n && skip.exists(file_pos)) begin
          // a missing sample: the edge passes without valid and the file moves on
          vif.valid <= 1'b0;
          file_pos++;
        end else if (running && vif.rst_n && file_pos < data.size() / 2) begin
          vif.valid <= 1'b1;
          vif.i <= data[2*file_pos];
          vif.q <= data[2*file_pos+1];
          file_pos++;
          written++;
        end else begin
          vif.valid <= 1'b0;
        end
      end
    endtask
  endclass

  // pulses and levels seen at the misc outputs
  class csh_pin_monitor;
    virtual csh_misc_io vif;
    longint             pps_rise[$];
    longint             irq_rise[IRQ_GROUPS][$];

    function new(virtual csh_misc_io io);
      vif = io;
    endfunction

    task automatic run(ref logic clk);
    endtask
  endclass

  // one ring in system memory
  class csh_ring;
    string       name;
    longint      base;
    int          size_bytes;
    int          record_bytes;
    longint      rd;
    int          records;
    bit          misread;

    function new(string n, longint b, int size, int rec);
      name = n;
      base = b;
      size_bytes = size;
      record_bytes = rec;
      rd = 0;
    endfunction
  endclass

  function automatic void prompt_from_words(logic [63:0] w[4], output prompt_rec_t p);
    p = {w[3], w[2], w[1], w[0]};
  endfunction

  function automatic string prompt_str(prompt_rec_t p);
    return $sformatf("chan %0d gen %0d index %0d samples %0d flags %b pc %0d p %0d,%0d",
                     p.chan, p.gen, p.index, p.samples, p.flags, p.period_count, p.p_i, p.p_q);
  endfunction

  function automatic string entry_str(meas_entry_t e);
    return $sformatf({"chan %0d gen %0d state %0d chip %0d frac %h pc %0d carr %h.%h ",
                      "cf %h kf %h cn0 %h lock %b flags %b slews %0d blanked %0d"},
                     e.chan, e.gen, int'(e.state), e.chip, e.chip_frac, e.period_count, e.carr_cycles,
                     e.carr_frac, e.carr_freq, e.code_freq, e.cn0, e.lock, e.flags, e.slew_count,
                     e.blanked);
  endfunction

  // compares ring records with the reference model, candidate by candidate
  class csh_scoreboard;
    csh_model      model;
    prompt_rec_t   prompt_pending[$];
    longint        meas_index_pending[$];
    meas_entry_t   meas_pending[$][];
    meas_header_t  header_pending[$];
    int            prompt_compared;
    int            meas_compared;
    int            header_compared;
    int            per_chan_prompts[];
    bit            compare_cn0;
    bit            allow_gaps;
    int            prompt_gaps;
    bit            compare_freq;
    prompt_rec_t   seen_prompts[$];
    meas_entry_t   seen_entries[$];
    longint        seen_entry_index[$];
    meas_header_t  seen_headers[$];
    longint        last_written_epoch;
    longint        epoch_first;
    longint        epoch_period;
    // off where the ring drops measurement records, which the skipped count does not cover
    bit            check_skipped;
    int            skipped_seen;
    int            band_fault_headers;

    function new(csh_model m);
      model = m;
      per_chan_prompts = new[m.num_chan];
      compare_cn0 = 1'b1;
      compare_freq = 1'b1;
      check_skipped = 1'b1;
      last_written_epoch = -1;
    endfunction

    function void add_prompt(prompt_rec_t p);
      prompt_pending.push_back(p);
      seen_prompts.push_back(p);
    endfunction

    function void add_meas(meas_header_t h, meas_entry_t e[]);
      header_pending.push_back(h);
      meas_pending.push_back(e);
      seen_headers.push_back(h);
      foreach (e[c]) begin
        seen_entries.push_back(e[c]);
        seen_entry_index.push_back(longint'(h.index));
      end
    endfunction

    // compares what the model has reached
    function void compare();
      while (prompt_pending.size() > 0 && model.prompt_due(prompt_pending[0])) begin
        compare_prompt(prompt_pending.pop_front());
      end
      while (header_pending.size() > 0 &&
             longint'(header_pending[0].index) < model.next_round - 1) begin
        meas_header_t h;
        meas_entry_t e[];
        h = header_pending.pop_front();
        e = meas_pending.pop_front();
        compare_meas(h, e);
      end
    endfunction

    function void compare_prompt(prompt_rec_t got);
      int c;
      bit matched;
      csh_chan_model keep[$];
      string detail;
      c = int'(got.chan);
      if (c >= model.num_chan) begin
        fail($sformatf("prompt record for channel %0d: %s", c, prompt_str(got)));
        return;
      end
      matched = 1'b0;
      detail = "";
      // records that the ring dropped are skipped when gaps are allowed
      if (allow_gaps) begin
        int skipped;
        skipped = 0;
        for (int h = 0; h < model.cand[c].size(); h++) begin
          csh_chan_model m = model.cand[c][h];
          int n;
          n = 0;
          while (m.prompt_q.size() > 0 && longint'(m.prompt_q[0].index) < longint'(got.index)) begin
            void'(m.prompt_q.pop_front());
            n++;
          end
          if (h == 0) skipped = n;
        end
        prompt_gaps += skipped;
      end
      for (int h = 0; h < model.cand[c].size(); h++) begin
        csh_chan_model m = model.cand[c][h];
        if (m.prompt_q.size() == 0) begin
          detail = {detail, $sformatf("\n  [%s] expected nothing", m.tag)};
          continue;
        end
        if (m.prompt_q[0] === got) begin
          void'(m.prompt_q.pop_front());
          keep.push_back(m);
          matched = 1'b1;
        end else begin
          detail = {detail, $sformatf("\n  [%s] expected %s", m.tag, prompt_str(m.prompt_q[0]))};
        end
      end
      checks++;
      if (!matched) begin
        fail($sformatf("prompt record mismatch\n  got %s%s", prompt_str(got), detail));
        for (int h = 0; h < model.cand[c].size(); h++) begin
          if (model.cand[c][h].prompt_q.size() > 0) void'(model.cand[c][h].prompt_q.pop_front());
        end
        return;
      end
      model.cand[c] = keep;
      prompt_compared++;
      per_chan_prompts[c]++;
    endfunction

    // skipped counts the epochs between two written records, and band_fault covers
    // the intervals of this epoch and of the skipped ones before it
    function void compare_header(meas_header_t h, longint k);
      longint index;
      longint expected_skipped;
      longint oldest;
      logic [7:0] expected;
      logic [7:0] unknown;
      int covered;
      index = longint'(h.index);
      expected_skipped = k - last_written_epoch - 1;
      if (check_skipped) begin
        checks++;
        if (longint'(h.skipped) != expected_skipped) begin
          fail($sformatf("measurement header at %0d: skipped %0d, expected %0d", index, h.skipped,
                         expected_skipped));
        end
      end
      last_written_epoch = k;
      skipped_seen += int'(h.skipped);
      oldest = csh_round_map::index_of(csh_round_map::count_of(index) -
                                       longint'(h.skipped) * model.epoch_period);
      while (model.fault_q.size() > 0 && model.fault_q[0].index < oldest) begin
        void'(model.fault_q.pop_front());
      end
      expected = '0;
      unknown = '0;
      covered = 0;
      while (model.fault_q.size() > 0 && model.fault_q[0].index <= index) begin
        band_fault_expect_t x;
        x = model.fault_q.pop_front();
        expected |= x.covered;
        unknown |= x.unknown;
        covered++;
      end
      checks++;
      if (covered != int'(h.skipped) + 1) begin
        fail($sformatf("measurement header at %0d: model has %0d epochs for skipped %0d", index,
                       covered, h.skipped));
      end else if (((h.band_fault ^ expected) & ~unknown) != 0) begin
        fail($sformatf("measurement header at %0d: band_fault %b, expected %b", index, h.band_fault,
                       expected));
      end
      if (h.band_fault != 0) band_fault_headers++;
    endfunction

    function bit entry_equal(meas_entry_t a, meas_entry_t b);
      if (!compare_cn0) begin
        a.cn0 = '0;
        b.cn0 = '0;
        a.lock = '0;
        b.lock = '0;
      end
      return a === b;
    endfunction

    function void compare_meas(meas_header_t h, meas_entry_t e[]);
      longint index;
      longint k;
      index = longint'(h.index);
      checks++;
      if (h.rtype != RecMeas) fail($sformatf("measurement header type %h", h.rtype));
      if (!model.is_meas_epoch(index)) fail($sformatf("measurement record at %0d is no epoch", index));
      k = (csh_round_map::count_of(index) - model.epoch_first) / model.epoch_period;
      if (longint'(h.epoch_count) != k) begin
        fail($sformatf("measurement epoch_count %0d, expected %0d", h.epoch_count, k));
      end
      if (int'(h.channels) != model.num_chan) begin
        fail($sformatf("measurement channels %0d, expected %0d", h.channels, model.num_chan));
      end
      compare_header(h, k);
      header_compared++;
      foreach (e[c]) begin
        bit matched;
        string detail;
        csh_chan_model keep[$];
        matched = 1'b0;
        detail = "";
        for (int hyp = 0; hyp < model.cand[c].size(); hyp++) begin
          csh_chan_model m = model.cand[c][hyp];
          meas_flags_t carry_flags;
          longint carry_blanked;
          // a skipped epoch latches nothing, so its flags and blanked count go to this entry
          carry_flags = '0;
          carry_blanked = 0;
          while (m.meas_q.size() > 0 && m.meas_q[0].index < index) begin
            if (m.meas_q[0].index >= csh_round_map::index_of(csh_round_map::count_of(index) -
                                     longint'(h.skipped) * model.epoch_period)) begin
              carry_flags |= m.meas_q[0].entry.flags;
              carry_blanked += longint'(m.meas_q[0].entry.blanked);
            end
            void'(m.meas_q.pop_front());
          end
          if (m.meas_q.size() == 0 || m.meas_q[0].index != index) begin
            detail = {detail, $sformatf("\n  [%s] no entry for epoch %0d", m.tag, index)};
            continue;
          end
          m.meas_q[0].entry.flags |= carry_flags;
          m.meas_q[0].entry.blanked += 32'(carry_blanked);
          m.meas_q[0].alt.flags |= carry_flags;
          m.meas_q[0].alt.blanked += 32'(carry_blanked);
          if (entry_equal(m.meas_q[0].entry, e[c]) ||
              (m.meas_q[0].has_alt && entry_equal(m.meas_q[0].alt, e[c]))) begin
            keep.push_back(m);
            matched = 1'b1;
          end else begin
            detail = {detail, $sformatf("\n  [%s] expected %s", m.tag, entry_str(m.meas_q[0].entry))};
            if (m.meas_q[0].has_alt) detail = {detail, $sformatf("\n  [%s] or       %s", m.tag,
                                                                 entry_str(m.meas_q[0].alt))};
          end
        end
        checks++;
        if (!matched) begin
          fail($sformatf("measurement entry mismatch at epoch %0d\n  got %s%s", index,
                         entry_str(e[c]), detail));
        end else begin
          model.cand[c] = keep;
          meas_compared++;
        end
      end
    endfunction

    // expected records that the ring never delivered, and records that the model never
    // let be compared
    function void final_check(longint last_round);
      foreach (prompt_pending[k]) begin
        if (longint'(prompt_pending[k].index) + 20000 < last_round) begin
          fail($sformatf("prompt record never compared: %s", prompt_str(prompt_pending[k])));
          break;
        end
      end
      foreach (model.cand[c]) begin
        csh_chan_model m;
        if (model.cand[c].size() == 0) continue;
        m = model.cand[c][0];
        foreach (m.prompt_q[k]) begin
          if (longint'(m.prompt_q[k].index) + 20000 < last_round) begin
            fail($sformatf("prompt record never written: %s", prompt_str(m.prompt_q[k])));
            break;
          end
        end
      end
    endfunction
  endclass

  function automatic logic [31:0] cfg_word(chan_cfg_t cfg, int word);
    logic [639:0] wide;
    wide = 640'(cfg);
    return wide[32*word +: 32];
  endfunction

endpackage
