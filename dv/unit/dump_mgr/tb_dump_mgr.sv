module tb_dump_mgr;
  import csh_pkg::*;

  localparam int unsigned NumLanes = 6;
  localparam int unsigned NumChannels = NumLanes * SLOTS;
  localparam int unsigned PromptDepth = 32;
  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned HazardCycles = 6;

  logic                       clk = 1'b0;
  logic                       rst_n;
  round_t                     round;
  reg_req_t                   reg_req;
  reg_rsp_t                   reg_rsp;
  logic        [NumLanes-1:0] lane_valid;
  dump_t       [NumLanes-1:0] lane_dump;
  logic        [NumLanes-1:0] lane_ready;
  logic                       dump_valid;
  dump_t                      dump;
  logic                       dump_sync;
  logic                       dump_ready;
  logic                       prompt_valid;
  prompt_rec_t                prompt;
  logic                       prompt_ready;
  logic                       upd_valid;
  update_t                    upd;
  logic                       upd_ready;
  logic                       irq_dropped;

  always #0.873ns clk = ~clk;

  csh_dump_mgr #(
    .NumLanes (NumLanes)
  ) u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .round_i              (round),
    .reg_req_i            (reg_req),
    .reg_rsp_o            (reg_rsp),
    .lane_dump_valid_i    (lane_valid),
    .lane_dump_i          (lane_dump),
    .lane_dump_ready_o    (lane_ready),
    .dump_valid_o         (dump_valid),
    .dump_o               (dump),
    .dump_sync_o          (dump_sync),
    .dump_ready_i         (dump_ready),
    .prompt_valid_o       (prompt_valid),
    .prompt_o             (prompt),
    .prompt_ready_i       (prompt_ready),
    .upd_valid_o          (upd_valid),
    .upd_o                (upd),
    .upd_ready_i          (upd_ready),
    .irq_prompt_dropped_o (irq_dropped)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // fake lanes: each presents the head of its own queue until it is taken
  dump_t       lane_queue[NumLanes][$];
  dump_t       forwarded[$];
  bit          forwarded_sync[$];
  longint unsigned forwarded_cycle[$];
  prompt_rec_t prompts[$];
  update_t     updates[$];
  int unsigned irq_count = 0;
  int unsigned dump_ready_percent = 100;
  int unsigned prompt_ready_percent = 100;
  int unsigned upd_ready_percent = 100;
  int unsigned upd_ready_every = 0;
  bit          prompt_hold = 1'b0;

  // two dumps of one channel are forwarded at least HazardCycles apart, in every test
  longint      last_forward[NumChannels];
  int unsigned spacing_checks = 0;
  int unsigned closest_spacing = 1000;

  // generation of each channel's last forwarded dump
  gen_t        last_gen[NumChannels];

  // per-channel logs for the comparison of two runs
  bit          log_channels = 1'b0;
  dump_t       chan_dumps[NumChannels][$];
  update_t     chan_updates[NumChannels][$];

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n) begin
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_valid[l] && lane_ready[l] && lane_queue[l].size() != 0) begin
          void'(lane_queue[l].pop_front());
        end
      end
      if (dump_valid && dump_ready) begin
        forwarded.push_back(dump);
        forwarded_sync.push_back(dump_sync);
        forwarded_cycle.push_back(cycle);
        if (dump.chan < NumChannels) begin
          spacing_checks++;
          if (cycle - last_forward[dump.chan] < closest_spacing) begin
            closest_spacing = cycle - last_forward[dump.chan];
          end
          check(cycle - last_forward[dump.chan] >= HazardCycles, $sformatf(
                "channel %0d forwarded %0d cycles after its previous dump", dump.chan,
                cycle - last_forward[dump.chan]));
          last_forward[dump.chan] = cycle;
          last_gen[dump.chan] = dump.gen;
          if (log_channels) chan_dumps[dump.chan].push_back(dump);
        end
      end
      if (prompt_valid && prompt_ready) prompts.push_back(prompt);
      if (upd_valid && upd_ready) begin
        updates.push_back(upd);
        if (log_channels && upd.chan < NumChannels) chan_updates[upd.chan].push_back(upd);
      end
      if (irq_dropped) irq_count++;
    end
    for (int l = 0; l < NumLanes; l++) begin
      lane_valid[l] <= lane_queue[l].size() != 0;
      lane_dump[l] <= lane_queue[l].size() != 0 ? lane_queue[l][0] : dump_t'('x);
    end
    dump_ready <= $urandom_range(99) < dump_ready_percent;
    prompt_ready <= !prompt_hold && $urandom_range(99) < prompt_ready_percent;
    upd_ready <= $urandom_range(99) < upd_ready_percent;
    if (upd_ready_every != 0) upd_ready <= cycle % upd_ready_every == 0;
  end

  // Cycles of the prompt FIFO (chapter, Prompt records). A record is written into the RAM two
  // cycles after its dump is taken, when the RAM holds fewer than 32 records, read from it when
  // the output stage would hold at most one record after the take of that cycle (a record read
  // in the cycle before counted), and offered from the second cycle after its read. Whether a
  // dump makes a record at all follows PROMPT_EN and the mask, which the record tests check.
  localparam int unsigned PromptRam = 32;
  longint unsigned take_cycles[$];
  int unsigned     fifo_ram = 0;
  int unsigned     fifo_reading = 0;
  int unsigned     fifo_out = 0;
  int unsigned     fifo_cycles = 0;
  int unsigned     fifo_offers = 0;
  int unsigned     fifo_errors = 0;
  bit              fifo_dropped = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_cycles.delete();
      fifo_ram = 0;
      fifo_reading = 0;
      fifo_out = 0;
      fifo_dropped = 1'b0;
    end else begin
      bit written;
      bit taken;
      bit read;
      bit formed;
      formed = u_dut.u_prompt.prompt_pending_q;
      if (lane_ready != '0) take_cycles.push_back(cycle);
      while (take_cycles.size() != 0 && take_cycles[0] + 2 < cycle) void'(take_cycles.pop_front());
      if (formed && (take_cycles.size() == 0 || take_cycles[0] + 2 != cycle)) begin
        fifo_errors++;
        if (fifo_errors <= 5) $error("cycle %0d: a prompt record formed without a take two cycles before", cycle);
      end
      // a drop pulses the interrupt in the next cycle
      if ((fifo_out != 0) != prompt_valid || irq_dropped != fifo_dropped) begin
        fifo_errors++;
        if (fifo_errors <= 5) begin
          $error("cycle %0d: prompt offered %0b and drop pulse %0b, the FIFO rule gives %0b and %0b",
                 cycle, prompt_valid, irq_dropped, fifo_out != 0, fifo_dropped);
        end
      end
      fifo_dropped = formed && fifo_ram >= PromptRam;
      taken = fifo_out != 0 && prompt_ready;
      read = fifo_ram != 0 && fifo_out + fifo_reading - int'(taken) <= 1;
      written = formed && fifo_ram < PromptRam;
      fifo_cycles++;
      if (taken) fifo_offers++;
      fifo_out = fifo_out - int'(taken) + fifo_reading;
      fifo_reading = int'(read);
      fifo_ram = fifo_ram + int'(written) - int'(read);
    end
  end

  // first cycle of each register request and of each take, for the timed INTCFG case
  longint unsigned reg_request_cycle;
  longint unsigned lane_take_cycle;
  bit              request_seen = 1'b0;

  always @(posedge clk) begin
    if (reg_req.valid && !request_seen) reg_request_cycle = cycle;
    request_seen = reg_req.valid;
    if (rst_n && lane_ready != '0) lane_take_cycle = cycle;
  end

  // register access
  task automatic reg_access(bit write, int unsigned offset, logic [31:0] wdata, logic [3:0] wstrb,
                            output logic [31:0] rdata, output bit err);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: write, addr: WIN_DUMP + REG_ADDR_W'(offset), wdata: wdata,
                 wstrb: wstrb};
    do @(negedge clk); while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    err = reg_rsp.err;
    reg_req = '0;
  endtask

  task automatic reg_write(int unsigned offset, logic [31:0] wdata, bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    reg_access(1'b1, offset, wdata, 4'hf, rdata, err);
    check(err == expect_err, $sformatf("write 0x%03x = 0x%08x: err %0d, expected %0d", offset, wdata,
                                       err, expect_err));
  endtask

  task automatic reg_read(int unsigned offset, output logic [31:0] rdata, input bit expect_err = 1'b0);
    bit err;
    reg_access(1'b0, offset, '0, 4'h0, rdata, err);
    check(err == expect_err, $sformatf("read 0x%03x: err %0d, expected %0d", offset, err, expect_err));
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_lanes_empty();
    int unsigned guard;
    bit busy;
    guard = 0;
    busy = 1'b1;
    while (busy && guard < 200_000) begin
      busy = 1'b0;
      for (int l = 0; l < NumLanes; l++) if (lane_queue[l].size() != 0) busy = 1'b1;
      @(negedge clk);
      guard++;
    end
    check(!busy, "lane queues never drained");
    idle(12);
  endtask

  // the update port has been idle for a while
  task automatic wait_updates_drained();
    int unsigned quiet;
    int unsigned guard;
    quiet = 0;
    guard = 0;
    while (quiet < 16 && guard < 100_000) begin
      @(negedge clk);
      quiet = upd_valid ? 0 : quiet + 1;
      guard++;
    end
    check(quiet >= 16, "update queue never drained");
  endtask

  function automatic dump_t random_dump(int c, longint unsigned tag);
    dump_t d;
    d.chan = chan_t'(c);
    d.gen = $urandom;
    d.index = index_t'(tag);
    d.samples = $urandom;
    d.flags = $urandom;
    d.flags.first = 1'b0;
    d.period_count = $urandom;
    d.carr_freq = $urandom;
    d.code_freq = $urandom;
    for (int t = 0; t < TAPS; t++) begin
      d.acc[t].i = $urandom;
      d.acc[t].q = $urandom;
    end
    return d;
  endfunction

  function automatic prompt_rec_t prompt_of(dump_t d);
    prompt_rec_t r;
    r = '0;
    r.index = d.index;
    r.gen = d.gen;
    r.rtype = RecPrompt;
    r.samples = d.samples;
    r.flags = d.flags;
    r.chan = d.chan;
    r.p_i = d.acc[TapP].i;
    r.p_q = d.acc[TapP].q;
    r.period_count = d.period_count;
    return r;
  endfunction

  longint unsigned next_tag = 1;
  bit mask[NumChannels];

  // every dump of a burst is checked once, by its tag in the index field
  task automatic check_forwarded(dump_t sent[$], string what);
    dump_t by_tag[longint unsigned];
    int unsigned seen[longint unsigned];
    foreach (sent[n]) by_tag[sent[n].index] = sent[n];
    foreach (forwarded[n]) begin
      longint unsigned tag;
      tag = forwarded[n].index;
      if (!by_tag.exists(tag)) begin
        check(1'b0, $sformatf("%s: unknown dump with tag %0d", what, tag));
      end else begin
        check(forwarded[n] === by_tag[tag], $sformatf("%s: dump %0d changed on its way", what, tag));
        if (seen.exists(tag)) seen[tag]++;
        else seen[tag] = 1;
      end
    end
    foreach (sent[n]) begin
      longint unsigned tag;
      tag = sent[n].index;
      check(seen.exists(tag) && seen[tag] == 1, $sformatf("%s: dump %0d forwarded %0d times", what,
                                                          tag, seen.exists(tag) ? seen[tag] : 0));
    end
  endtask

  // 84 dumps ready in one round
  task automatic burst_test(bit prompt_full);
    dump_t sent[$];
    longint unsigned first;
    longint unsigned last;
    int unsigned enabled;
    prompt_rec_t want[$];
    enabled = 0;
    forwarded.delete();
    forwarded_cycle.delete();
    prompts.delete();
    for (int l = 0; l < NumLanes; l++) begin
      for (int s = 0; s < SLOTS; s++) begin
        dump_t d;
        d = random_dump(l * SLOTS + s, next_tag++);
        lane_queue[l].push_back(d);
        sent.push_back(d);
      end
    end
    wait_lanes_empty();
    idle(20);
    check(forwarded.size() == NumChannels, $sformatf("burst: %0d dumps forwarded", forwarded.size()));
    first = forwarded_cycle[0];
    last = forwarded_cycle[forwarded_cycle.size()-1];
    check(last - first + 1 == NumChannels, $sformatf("burst: %0d dumps took %0d cycles",
                                                     forwarded.size(), last - first + 1));
    $display("burst of %0d dumps collected in %0d cycles%s", forwarded.size(), last - first + 1,
             prompt_full ? " with the prompt FIFO held full" : "");
    check_forwarded(sent, "burst");
    // round robin: every run of six dumps in a full burst takes one from each lane
    for (int n = 0; n + NumLanes <= forwarded.size(); n += NumLanes) begin
      bit [NumLanes-1:0] lanes;
      lanes = '0;
      for (int m = n; m < n + NumLanes; m++) lanes[forwarded[m].chan / SLOTS] = 1'b1;
      check(&lanes, $sformatf("burst: dumps %0d to %0d came from lanes %b", n, n + NumLanes - 1,
                              lanes));
    end
    foreach (forwarded[n]) begin
      if (mask[forwarded[n].chan]) begin
        want.push_back(prompt_of(forwarded[n]));
        enabled++;
      end
    end
    if (!prompt_full) begin
      check(prompts.size() == want.size(), $sformatf("burst: %0d prompt records, expected %0d",
                                                     prompts.size(), want.size()));
      foreach (prompts[n]) begin
        if (n < want.size()) check(prompts[n] === want[n], $sformatf("prompt record %0d differs", n));
      end
    end else begin
      logic [31:0] drops;
      int unsigned kept;
      check(prompts.size() == 0, "prompt records written while the ring was held");
      reg_read('h00C, drops);
      kept = enabled - drops;
      check(kept >= PromptDepth, $sformatf("prompt FIFO kept only %0d records", kept));
      check(irq_count == drops, $sformatf("%0d drop interrupts for %0d drops", irq_count, drops));
      prompt_hold = 1'b0;
      idle(200);
      check(prompts.size() == kept, $sformatf("%0d prompt records after release, %0d kept",
                                              prompts.size(), kept));
      foreach (prompts[n]) begin
        if (n < want.size()) check(prompts[n] === want[n], $sformatf("kept prompt record %0d differs", n));
      end
      $display("prompt FIFO held full: %0d enabled records, %0d kept, %0d dropped and counted",
               enabled, kept, drops);
    end
  endtask

  // random arrivals with backpressure, lane order must hold
  task automatic backpressure_test(int unsigned total);
    dump_t sent[$];
    longint unsigned lane_of[longint unsigned];
    longint unsigned last_tag[NumLanes];
    int unsigned slot[NumLanes];
    forwarded.delete();
    prompts.delete();
    dump_ready_percent = 35;
    foreach (slot[l]) slot[l] = 0;
    // a lane holds one dump per slot, so its slots come round in turn
    for (int n = 0; n < total; n++) begin
      int l;
      dump_t d;
      l = $urandom_range(NumLanes - 1);
      d = random_dump(l * SLOTS + slot[l], next_tag++);
      slot[l] = slot[l] == SLOTS - 1 ? 0 : slot[l] + 1;
      lane_queue[l].push_back(d);
      lane_of[d.index] = l;
      sent.push_back(d);
      if ($urandom_range(3) == 0) idle($urandom_range(1, 6));
    end
    wait_lanes_empty();
    dump_ready_percent = 100;
    idle(20);
    check(forwarded.size() == total, $sformatf("backpressure: %0d of %0d dumps forwarded",
                                               forwarded.size(), total));
    check_forwarded(sent, "backpressure");
    foreach (last_tag[l]) last_tag[l] = 0;
    foreach (forwarded[n]) begin
      longint unsigned tag;
      int l;
      tag = forwarded[n].index;
      l = lane_of.exists(tag) ? lane_of[tag] : 0;
      check(tag > last_tag[l], $sformatf("lane %0d order broken at tag %0d", l, tag));
      last_tag[l] = tag;
    end
  endtask

  // registers

  task automatic set_mask(int unsigned seed_bits);
    logic [95:0] bits;
    bits = {$urandom, $urandom, $urandom};
    if (seed_bits == 0) bits = '1;
    for (int w = 0; w < 3; w++) reg_write('h020 + 4 * w, bits[32*w+:32]);
    for (int c = 0; c < NumChannels; c++) mask[c] = bits[c];
  endtask

  function automatic logic [31:0] synccfg(int unsigned mode, bit data, int unsigned confirm,
                                          int unsigned len_m1, int unsigned loss,
                                          int unsigned bits, int unsigned thresh);
    return (32'(thresh) << 26) | (32'(bits) << 20) | (32'(loss) << 16) | (32'(len_m1) << 8) |
        (32'(confirm) << 4) | (32'(data) << 2) | 32'(mode);
  endfunction

  task automatic register_checks();
    logic [31:0] value;
    reg_read('h000, value);
    check(value == 0, $sformatf("DUMP_CTRL reset 0x%08x", value));
    for (int w = 0; w < 3; w++) begin
      logic [31:0] want;
      want = w < 2 ? '1 : 32'(20'hfffff);
      reg_read('h020 + 4 * w, value);
      check(value == want, $sformatf("PROMPT_MASK%0d reset 0x%08x", w, value));
    end
    reg_write('h028, '1);
    reg_read('h028, value);
    check(value == 32'h000f_ffff, $sformatf("PROMPT_MASK2 keeps bits of missing channels: 0x%08x",
                                            value));
    for (int c = 0; c < NumChannels; c += 13) begin
      reg_read('h100 + 4 * c, value);
      check(value == 32'h1, $sformatf("INTCFG[%0d] reset 0x%08x", c, value));
    end
    reg_write('h100, 32'h0001_0000, 1'b1);
    reg_write('h100, 32'h0001_0015, 1'b1);
    reg_write('h100, 32'h0001_0404, 1'b1);
    reg_write('h100, 32'h0001_0314);
    reg_read('h100, value);
    check(value == 32'h0001_0314, $sformatf("INTCFG[0] reads 0x%08x", value));
    reg_write('h100, 32'h0000_0001);
    reg_write('h004, 0, 1'b1);
    reg_write('h008, 0, 1'b1);
    reg_write('h00C, 0, 1'b1);
    reg_write('h010, 0, 1'b1);
    reg_write('h014, 0, 1'b1);
    reg_read('h018, value);
    check(value == 0, $sformatf("SYNC_GAINED reset %0d", value));
    reg_read('h01C, value);
    check(value == 0, $sformatf("SYNC_LOST reset %0d", value));
    reg_write('h018, 0, 1'b1);
    reg_write('h01C, 0, 1'b1);
    reg_read('h030, value, 1'b1);
    reg_read('h02C, value, 1'b1);
    // synchronization settings: legal and refused writes, status and write-only codes
    reg_read('h300, value);
    check(value == 0, $sformatf("SYNCCFG[0] reset 0x%08x", value));
    reg_write('h300, synccfg(3, 0, 1, 19, 1, 1, 1), 1'b1);
    reg_write('h300, synccfg(1, 0, 1, 0, 1, 0, 0), 1'b1);
    reg_write('h300, synccfg(1, 0, 0, 3, 1, 0, 0), 1'b1);
    reg_write('h300, synccfg(1, 0, 1, 19, 0, 0, 0), 1'b1);
    reg_write('h300, synccfg(2, 0, 0, 20, 4, 8, 3), 1'b1);
    reg_write('h300, synccfg(2, 0, 0, 19, 4, 0, 3), 1'b1);
    reg_write('h300, synccfg(2, 0, 0, 19, 4, 8, 0), 1'b1);
    reg_write('h300, synccfg(2, 0, 0, 19, 4, 8, 3));
    reg_read('h300, value);
    check(value == synccfg(2, 0, 0, 19, 4, 8, 3), $sformatf("SYNCCFG[0] reads 0x%08x", value));
    reg_write('h300, synccfg(1, 1, 2, 127, 15, 63, 63) | 32'h0000_8008);
    reg_read('h300, value);
    check(value == synccfg(1, 1, 2, 127, 15, 63, 63), $sformatf("SYNCCFG[0] reads 0x%08x", value));
    reg_write('h300, 0);
    reg_read('h300 + 4 * NumChannels, value, 1'b1);
    reg_read('h500, value);
    check(value == 0, $sformatf("SYNC_STATUS[0] reset 0x%08x", value));
    reg_write('h500, 0, 1'b1);
    reg_write('h800, 32'h1234_5678);
    reg_read('h800, value, 1'b1);
    begin
      bit err;
      reg_access(1'b1, 'h804, 32'h1, 4'h1, value, err);
      check(err, "a SECCODE write with partial strobes is refused");
    end
    reg_write('h800 + 16 * NumChannels, 0, 1'b1);
    reg_read('h001, value, 1'b1);
    reg_read('h100 + 4 * NumChannels, value, 1'b1);
  endtask

  // integration control against a model of the lane and of the posting rule
  typedef struct {
    int unsigned     period;
    longint unsigned base;
    int unsigned     p;
    int unsigned     lane_periods;
    int unsigned     in_integration;
    bit              pending;
    int unsigned     pending_periods;
    int unsigned     pending_phase;
    longint unsigned pending_apply;
    gen_t            pending_gen;
    gen_t            gen;
    gen_t            reseed_gen;
    bit              first_due;
    bit              reseed_due;
    int unsigned     cfg_periods;
    int unsigned     cfg_phase;
    bit              cfg_enable;
    int unsigned     change_step;
    bit              aligned_seen;
  } lane_chan_t;

  typedef struct {
    bit          known;
    gen_t        gen;
    int unsigned periods;
    int unsigned phase;
  } posted_m;

  lane_chan_t chan_state[NumChannels];
  posted_m    posted[NumChannels];
  update_t    expected_updates[$];
  int unsigned model_posts = 0;
  int unsigned alignment_checks = 0;

  // the posting rule of the dump manager chapter
  function automatic void model_post(dump_t d);
    int c;
    posted_m cur;
    int unsigned n;
    int unsigned ph;
    int unsigned post_periods;
    c = d.chan;
    cur = posted[c];
    n = chan_state[c].cfg_periods;
    ph = chan_state[c].cfg_phase;
    post_periods = 0;
    if (d.flags.first) begin
      cur = '{known: 1'b1, gen: d.gen, periods: 1, phase: 0};
    end else if (cur.gen != d.gen) begin
      cur.known = 1'b0;
    end
    cur.gen = d.gen;
    if (chan_state[c].cfg_enable && !(cur.known && cur.periods == n && cur.phase == ph)) begin
      if (n == 1 || !(cur.known && cur.periods == 1)) begin
        post_periods = 1;
      end else if (d.period_count % n == (ph + n - 1) % n) begin
        post_periods = n;
      end
    end
    if (post_periods != 0) begin
      update_t u;
      int unsigned lead;
      u = '0;
      lead = d.samples / 2;
      if (lead == 0) lead = 1;
      if (lead > T_APPLY) lead = T_APPLY;
      u.chan = d.chan;
      u.gen = d.gen;
      u.apply_index = d.index + lead;
      u.intctl_vld = 1'b1;
      u.int_periods = PERIODS_W'(post_periods);
      expected_updates.push_back(u);
      cur.known = 1'b1;
      cur.periods = post_periods;
      cur.phase = post_periods == 1 ? 0 : ph;
      model_posts++;
    end
    posted[c] = cur;
  endfunction

  task automatic configure(int c, int unsigned n, int unsigned ph, bit enable, int unsigned step);
    reg_write('h100 + 4 * c, (enable << 16) | (ph << 8) | n);
    chan_state[c].cfg_periods = n;
    chan_state[c].cfg_phase = ph;
    chan_state[c].cfg_enable = enable;
    chan_state[c].change_step = step;
    chan_state[c].aligned_seen = 1'b0;
  endtask

  // one code period of every channel: epochs, dumps, then the updates they cause
  task automatic lane_step(int unsigned step, int unsigned commit_per_mille);
    forwarded.delete();
    for (int c = 0; c < NumChannels; c++) begin
      lane_chan_t s;
      longint unsigned epoch;
      bit close;
      bit truncated;
      bit commit;
      bit reseed_commit;
      s = chan_state[c];
      close = 1'b0;
      truncated = 1'b0;
      commit = $urandom_range(999) < commit_per_mille;
      reseed_commit = commit && $urandom_range(1);
      s.p++;
      s.in_integration++;
      epoch = s.base + longint'(s.p) * s.period;
      if (commit) begin
        s.gen++;
        s.change_step = step;
        s.aligned_seen = 1'b0;
        close = 1'b1;
        truncated = s.in_integration < s.lane_periods;
        if (reseed_commit) begin
          s.reseed_gen = s.gen;
          s.reseed_due = 1'b1;
        end
      end
      if (s.pending && epoch >= s.pending_apply) begin
        s.pending = 1'b0;
        close = 1'b1;
        truncated = s.in_integration < s.lane_periods;
        s.lane_periods = s.pending_periods;
        // a longer integration must start on the phase that was configured when it was posted
        if (s.pending_periods > 1) begin
          alignment_checks++;
          check(s.p % s.pending_periods == s.pending_phase, $sformatf(
                "channel %0d: %0d-period integrations start at period %0d, phase %0d", c,
                s.pending_periods, s.p, s.pending_phase));
          if (!s.aligned_seen) begin
            s.aligned_seen = 1'b1;
            check(step - s.change_step <= 20 + s.pending_periods + 4, $sformatf(
                  "channel %0d started %0d-period integrations %0d periods after the change", c,
                  s.pending_periods, step - s.change_step));
          end
        end
      end
      if (s.in_integration >= s.lane_periods) close = 1'b1;
      if (close) begin
        dump_t d;
        d = random_dump(c, 0);
        d.gen = s.gen;
        d.index = epoch;
        d.period_count = s.p;
        d.samples = DUMP_LEN_W'(s.in_integration * s.period);
        d.flags = '0;
        d.flags.first = s.first_due;
        d.flags.truncated = truncated;
        d.flags.reseed = s.reseed_due;
        if (!truncated) s.reseed_due = 1'b0;
        s.first_due = 1'b0;
        s.in_integration = 0;
        chan_state[c] = s;
        lane_queue[c / SLOTS].push_back(d);
      end else begin
        chan_state[c] = s;
      end
    end
    wait_lanes_empty();
    foreach (forwarded[n]) model_post(forwarded[n]);
    idle(30);
    wait_updates_drained();
    // the lane takes the records, a newer one replaces an older one
    while (updates.size() != 0) begin
      update_t u;
      int c;
      u = updates.pop_front();
      c = u.chan;
      if (expected_updates.size() == 0) begin
        check(1'b0, $sformatf("unexpected update for channel %0d", c));
      end else begin
        update_t want;
        want = expected_updates.pop_front();
        check(u === want, $sformatf(
              "update for channel %0d: periods %0d apply %0d gen %0d, model channel %0d periods %0d apply %0d gen %0d",
              c, u.int_periods, u.apply_index, u.gen, want.chan, want.int_periods, want.apply_index,
              want.gen));
      end
      if ($signed(u.gen - chan_state[c].reseed_gen) >= 0) begin
        chan_state[c].pending = 1'b1;
        chan_state[c].pending_periods = u.int_periods;
        chan_state[c].pending_apply = u.apply_index;
        chan_state[c].pending_gen = u.gen;
        chan_state[c].pending_phase = u.int_periods > 1 ? chan_state[c].cfg_phase : 0;
      end
    end
    check(expected_updates.size() == 0, $sformatf("%0d updates missing", expected_updates.size()));
    expected_updates.delete();
  endtask

  task automatic intctl_test();
    logic [31:0] value;
    for (int c = 0; c < NumChannels; c++) begin
      chan_state[c] = '{default: 0};
      chan_state[c].period = $urandom_range(520, 1500);
      chan_state[c].base = longint'($urandom) << 4;
      chan_state[c].lane_periods = 1;
      chan_state[c].gen = $urandom;
      chan_state[c].reseed_gen = chan_state[c].gen;
      chan_state[c].first_due = 1'b1;
      chan_state[c].cfg_periods = 1;
      // odd channels have tracked for a long time and start with a large period count
      if (c % 2 == 1) begin
        chan_state[c].first_due = 1'b0;
        chan_state[c].p = $urandom_range(32'hffff_0000, 32'h0000_1000);
      end
      posted[c] = '{default: 0};
    end
    updates.delete();
    prompts.delete();
    // starts, then configuration changes, while a few channels take commits
    for (int step = 0; step < 260; step++) begin
      if (step == 3 || step == 90 || step == 170) begin
        for (int c = 0; c < NumChannels; c++) begin
          int unsigned n;
          n = $urandom_range(1, 20);
          configure(c, n, $urandom_range(0, n - 1), $urandom_range(9) != 0, step);
        end
      end
      if (step == 120) begin
        for (int c = 0; c < NumChannels; c += 3) begin
          chan_state[c].first_due = 1'b1;
          chan_state[c].gen++;
          chan_state[c].reseed_gen = chan_state[c].gen;
          chan_state[c].lane_periods = 1;
          chan_state[c].pending = 1'b0;
          chan_state[c].p = 0;
          chan_state[c].in_integration = 0;
          chan_state[c].base += longint'(step + 1) * chan_state[c].period;
          chan_state[c].change_step = step;
          chan_state[c].aligned_seen = 1'b0;
        end
      end
      lane_step(step, step > 200 ? 0 : 4);
    end
    reg_read('h010, value);
    check(value == model_posts, $sformatf("INTCTL_POSTS %0d, model %0d", value, model_posts));
    reg_read('h014, value);
    check(value == 0, $sformatf("INTCTL_DEFERRED %0d", value));
    check(prompts.size() == 0, $sformatf("%0d prompt records with prompts disabled", prompts.size()));
    check(alignment_checks > 200, $sformatf("only %0d aligned dumps checked", alignment_checks));
    $display("integration control: %0d records posted, %0d aligned dumps checked", model_posts,
             alignment_checks);
    // every enabled channel ends on its configured length
    for (int c = 0; c < NumChannels; c++) begin
      if (chan_state[c].cfg_enable) begin
        check(chan_state[c].lane_periods == chan_state[c].cfg_periods, $sformatf(
              "channel %0d runs %0d periods, configured %0d", c, chan_state[c].lane_periods,
              chan_state[c].cfg_periods));
      end
    end
  endtask

  // period counts modulo every length: a start dump with a random count posts only before the phase
  task automatic residue_test(int unsigned rounds);
    int unsigned posts_before;
    posts_before = model_posts;
    for (int r = 0; r < rounds; r++) begin
      forwarded.delete();
      updates.delete();
      for (int c = 0; c < NumChannels; c++) begin
        int unsigned n;
        n = $urandom_range(2, 20);
        configure(c, n, $urandom_range(0, n - 1), 1'b1, 0);
      end
      for (int c = 0; c < NumChannels; c++) begin
        dump_t d;
        d = random_dump(c, 0);
        d.flags = '0;
        d.flags.first = 1'b1;
        d.samples = DUMP_LEN_W'(1000);
        d.period_count = $urandom;
        // counts with nearly every bit set give the largest weighted sums
        if ($urandom_range(3) == 0) d.period_count = ~32'($urandom_range(0, 1023));
        if ($urandom_range(1)) d.period_count = d.period_count - (d.period_count % 20) + 19;
        if ($urandom_range(1)) begin
          d.period_count = d.period_count - ((d.period_count + 1) % chan_state[c].cfg_periods) +
              chan_state[c].cfg_phase;
        end
        // the largest sums of all, for the lengths that reach 16 * n, in the first round
        if (r == 0 && c < 8) begin
          int unsigned n;
          n = c % 4 == 0 ? 3 : c % 4 == 1 ? 5 : c % 4 == 2 ? 17 : 19;
          d.period_count = '1;
          configure(c, n, c < 4 ? (d.period_count % n + 1) % n : d.period_count % n, 1'b1, 0);
        end
        lane_queue[c / SLOTS].push_back(d);
      end
      wait_lanes_empty();
      foreach (forwarded[n]) model_post(forwarded[n]);
      idle(30);
      check(updates.size() == expected_updates.size(), $sformatf(
            "residues: %0d records, model %0d", updates.size(), expected_updates.size()));
      while (updates.size() != 0 && expected_updates.size() != 0) begin
        update_t u;
        update_t want;
        u = updates.pop_front();
        want = expected_updates.pop_front();
        check(u === want, $sformatf("residues: record for channel %0d, model channel %0d", u.chan,
                                    want.chan));
      end
      expected_updates.delete();
    end
    $display("period count residues: %0d start dumps, %0d records", rounds * NumChannels,
             model_posts - posts_before);
  endtask

  // the apply index leads the dump index by half the dump, from 1 to T_apply rounds
  task automatic lead_test();
    int unsigned lengths[5] = '{0, 1, 3, 600, 100_000};
    updates.delete();
    for (int n = 0; n < 5; n++) begin
      dump_t d;
      d = random_dump(n * SLOTS, 0);
      d.flags = '0;
      // a generation other than that of the channel's last dump, so its state is unknown
      d.gen = last_gen[n * SLOTS] + 8'd50 + 8'(n);
      d.samples = DUMP_LEN_W'(lengths[n]);
      configure(n * SLOTS, 7, 2, 1'b1, 0);
      lane_queue[n].push_back(d);
      wait_lanes_empty();
      idle(20);
      check(updates.size() == 1, $sformatf("%0d records for a dump of %0d samples", updates.size(),
                                           lengths[n]));
      if (updates.size() == 1) begin
        longint unsigned lead;
        lead = lengths[n] / 2;
        if (lead < 1) lead = 1;
        if (lead > T_APPLY) lead = T_APPLY;
        check(updates[0].apply_index == d.index + lead && updates[0].int_periods == 1, $sformatf(
              "dump of %0d samples: apply index %0d after the dump, %0d periods", lengths[n],
              updates[0].apply_index - d.index, updates[0].int_periods));
      end
      updates.delete();
    end
  endtask

  // a held update port queues one record per channel, so no post is deferred; a newer post
  // replaces a record of its channel that still waits
  task automatic queue_test();
    logic [31:0] value;
    logic [31:0] posts_before;
    update_t posted_first[$];
    update_t want[$];
    int unsigned first_chan;
    bit seen[NumChannels];
    gen_t second_gen[NumChannels];
    upd_ready_percent = 0;
    for (int c = 0; c < NumChannels; c++) configure(c, 4, 1, 1'b1, 0);
    reg_read('h010, posts_before);
    forwarded.delete();
    updates.delete();
    expected_updates.delete();
    for (int c = 0; c < NumChannels; c++) begin
      dump_t d;
      d = random_dump(c, 0);
      d.flags = '0;
      // earlier tests leave random generations behind, so step from the last one seen
      d.gen = last_gen[c] + 8'd100;
      d.samples = DUMP_LEN_W'(1000);
      lane_queue[c / SLOTS].push_back(d);
    end
    wait_lanes_empty();
    foreach (forwarded[n]) model_post(forwarded[n]);
    idle(20);
    reg_read('h014, value);
    check(value == 0, $sformatf("INTCTL_DEFERRED %0d after %0d posts into a held port", value,
                                NumChannels));
    reg_read('h010, value);
    check(value - posts_before == NumChannels, $sformatf("%0d posts counted, %0d made",
                                                         value - posts_before, NumChannels));
    upd_ready_percent = 100;
    wait_updates_drained();
    check(updates.size() == NumChannels, $sformatf("%0d records from the held port",
                                                   updates.size()));
    foreach (updates[n]) begin
      if (n < expected_updates.size()) begin
        check(updates[n] === expected_updates[n], $sformatf(
              "held port: record %0d for channel %0d, model channel %0d", n, updates[n].chan,
              expected_updates[n].chan));
      end
    end
    updates.delete();
    expected_updates.delete();

    // two posts of every channel while the port is held: one-period records, then the
    // four-period ones from the next dumps, whose period count is one before the phase
    upd_ready_percent = 0;
    forwarded.delete();
    foreach (second_gen[c]) second_gen[c] = last_gen[c] + 8'd10;
    for (int round_number = 0; round_number < 2; round_number++) begin
      for (int c = 0; c < NumChannels; c++) begin
        dump_t d;
        d = random_dump(c, 0);
        d.flags = '0;
        d.gen = second_gen[c];
        d.samples = DUMP_LEN_W'(2000);
        d.index = index_t'(longint'(c) * 100_000 + round_number * 2000);
        d.period_count = 32'd399 + round_number;
        lane_queue[c / SLOTS].push_back(d);
      end
      wait_lanes_empty();
    end
    foreach (forwarded[n]) model_post(forwarded[n]);
    idle(20);
    // the first record has left the queue for the output register, so only its channel's
    // second post is queued anew; every other channel's second post replaces its first
    foreach (seen[c]) seen[c] = 1'b0;
    first_chan = expected_updates[0].chan;
    want.push_back(expected_updates[0]);
    for (int n = 0; n < NumChannels; n++) posted_first.push_back(expected_updates[n]);
    foreach (posted_first[n]) begin
      int c;
      c = posted_first[n].chan;
      if (c != first_chan) begin
        for (int m = NumChannels; m < expected_updates.size(); m++) begin
          if (expected_updates[m].chan == c) want.push_back(expected_updates[m]);
        end
      end
    end
    for (int m = NumChannels; m < expected_updates.size(); m++) begin
      if (expected_updates[m].chan == first_chan) want.push_back(expected_updates[m]);
    end
    check(expected_updates.size() == 2 * NumChannels && want.size() == NumChannels + 1, $sformatf(
          "replacement case: model made %0d posts, %0d to deliver", expected_updates.size(),
          want.size()));
    reg_read('h014, value);
    check(value == NumChannels - 1, $sformatf("INTCTL_DEFERRED %0d replacements, expected %0d",
                                              value, NumChannels - 1));
    upd_ready_percent = 100;
    wait_updates_drained();
    check(updates.size() == want.size(), $sformatf("%0d records after replacement, expected %0d",
                                                   updates.size(), want.size()));
    foreach (updates[n]) begin
      if (n < want.size()) begin
        check(updates[n] === want[n], $sformatf(
              "replacement case: record %0d for channel %0d periods %0d, expected channel %0d periods %0d",
              n, updates[n].chan, updates[n].int_periods, want[n].chan, want[n].int_periods));
      end
    end
    $display("update queue: %0d posts held and delivered, %0d replaced by newer posts",
             NumChannels, NumChannels - 1);
    updates.delete();
    expected_updates.delete();
  endtask

  // the lanes of a 40-round code: every channel dumps at its slot of the epoch round, and
  // channel 13 is disabled at its next pass, 14 cycles after its epoch dump
  task automatic hazard_test(int unsigned ready_percent);
    dump_t sent[$];
    longint unsigned lane_of[longint unsigned];
    longint unsigned last_tag[NumChannels];
    forwarded.delete();
    forwarded_cycle.delete();
    dump_ready_percent = ready_percent;
    for (int k = 0; k < 28; k++) begin
      @(negedge clk);
      if (k < SLOTS) begin
        for (int l = 0; l < 2; l++) begin
          dump_t d;
          d = random_dump(l * SLOTS + k, next_tag++);
          d.samples = DUMP_LEN_W'(40);
          lane_queue[l].push_back(d);
          sent.push_back(d);
        end
      end
      if (k == 27) begin
        dump_t d;
        d = random_dump(13, next_tag++);
        d.samples = DUMP_LEN_W'(1);
        d.flags.truncated = 1'b1;
        lane_queue[0].push_back(d);
        sent.push_back(d);
      end
    end
    wait_lanes_empty();
    dump_ready_percent = 100;
    idle(20);
    check(forwarded.size() == 29, $sformatf("disable now: %0d of 29 dumps forwarded",
                                            forwarded.size()));
    check_forwarded(sent, "disable now");
    foreach (last_tag[c]) last_tag[c] = 0;
    foreach (forwarded[n]) begin
      check(forwarded[n].index > last_tag[forwarded[n].chan], $sformatf(
            "channel %0d reordered at tag %0d", forwarded[n].chan, forwarded[n].index));
      last_tag[forwarded[n].chan] = forwarded[n].index;
    end
    begin
      longint unsigned times[$];
      foreach (forwarded[n]) if (forwarded[n].chan == 13) times.push_back(forwarded_cycle[n]);
      if (times.size() == 2) begin
        $display("disable now at ready %0d%%: the two dumps of channel 13 left %0d cycles apart",
                 ready_percent, times[1] - times[0]);
      end
    end
  endtask

  // short codes on every lane with backpressure: the lane buffers fill and drain in bursts
  task automatic short_code_test(int unsigned rounds);
    dump_t sent[$];
    int unsigned period[NumChannels];
    longint unsigned last_tag[NumChannels];
    forwarded.delete();
    forwarded_cycle.delete();
    dump_ready_percent = 60;
    foreach (period[c]) period[c] = $urandom_range(12, 24);
    for (int r = 1; r <= rounds; r++) begin
      for (int k = 0; k < SLOTS; k++) begin
        @(negedge clk);
        for (int l = 0; l < NumLanes; l++) begin
          int c;
          c = l * SLOTS + k;
          if (r % period[c] == 0) begin
            dump_t d;
            d = random_dump(c, next_tag++);
            lane_queue[l].push_back(d);
            sent.push_back(d);
          end
        end
      end
    end
    wait_lanes_empty();
    dump_ready_percent = 100;
    idle(20);
    check(forwarded.size() == sent.size(), $sformatf("short codes: %0d of %0d dumps forwarded",
                                                     forwarded.size(), sent.size()));
    check_forwarded(sent, "short codes");
    foreach (last_tag[c]) last_tag[c] = 0;
    foreach (forwarded[n]) begin
      check(forwarded[n].index > last_tag[forwarded[n].chan], $sformatf(
            "short codes: channel %0d reordered at tag %0d", forwarded[n].chan,
            forwarded[n].index));
      last_tag[forwarded[n].chan] = forwarded[n].index;
    end
    $display("short codes: %0d dumps over %0d rounds, closest spacing of one channel so far %0d cycles",
             sent.size(), rounds, closest_spacing);
  endtask

  // Two runs from reset that differ only in channel 0's INTCFG.ENABLE, with the update port
  // taking one record in three. Every other channel must see the same records and dumps.
  task automatic isolation_run(bit channel0_enabled, int unsigned steps);
    rst_n = 1'b0;
    foreach (lane_queue[l]) lane_queue[l].delete();
    idle(5);
    rst_n = 1'b1;
    idle(3);
    forwarded.delete();
    updates.delete();
    expected_updates.delete();
    for (int c = 0; c < NumChannels; c++) begin
      chan_state[c] = '{default: 0};
      chan_state[c].period = 600 + 7 * c;
      chan_state[c].base = longint'(c) << 20;
      chan_state[c].lane_periods = 1;
      chan_state[c].gen = 8'(c);
      chan_state[c].reseed_gen = chan_state[c].gen;
      chan_state[c].first_due = 1'b1;
      posted[c] = '{default: 0};
      chan_dumps[c].delete();
      chan_updates[c].delete();
      last_forward[c] = -1000;
    end
    for (int c = 0; c < NumChannels; c++) begin
      configure(c, 2, 0, c == 0 ? channel0_enabled : 1'b1, 0);
    end
    upd_ready_every = 3;
    log_channels = 1'b1;
    for (int step = 0; step < steps; step++) lane_step(step, 0);
    log_channels = 1'b0;
    upd_ready_every = 0;
  endtask

  task automatic isolation_test();
    dump_t   dumps_a[NumChannels][$];
    update_t updates_a[NumChannels][$];
    int unsigned differing;
    int unsigned compared;
    differing = 0;
    compared = 0;
    isolation_run(1'b1, 6);
    foreach (chan_dumps[c]) begin
      dumps_a[c] = chan_dumps[c];
      updates_a[c] = chan_updates[c];
    end
    isolation_run(1'b0, 6);
    for (int c = 1; c < NumChannels; c++) begin
      bit same;
      same = dumps_a[c].size() == chan_dumps[c].size() &&
          updates_a[c].size() == chan_updates[c].size();
      for (int n = 0; n < dumps_a[c].size(); n++) begin
        if (n < chan_dumps[c].size()) begin
          dump_t x;
          dump_t y;
          x = dumps_a[c][n];
          y = chan_dumps[c][n];
          compared++;
          if (x.index != y.index || x.samples != y.samples || x.period_count != y.period_count ||
              x.flags != y.flags || x.gen != y.gen) begin
            same = 1'b0;
          end
        end
      end
      for (int n = 0; n < updates_a[c].size(); n++) begin
        if (n < chan_updates[c].size()) begin
          compared++;
          if (updates_a[c][n] !== chan_updates[c][n]) same = 1'b0;
        end
      end
      if (!same) differing++;
      check(same, $sformatf("channel %0d: %0d dumps and %0d records with channel 0 enabled, %0d and %0d without, or different contents",
                            c, dumps_a[c].size(), updates_a[c].size(), chan_dumps[c].size(),
                            chan_updates[c].size()));
    end
    check(updates_a[0].size() != 0 && chan_updates[0].size() == 0, $sformatf(
          "channel 0 has %0d records enabled and %0d disabled", updates_a[0].size(),
          chan_updates[0].size()));
    $display("isolation: %0d dumps and records of channels 1 to %0d compared between the runs, %0d channels differ",
             compared, NumChannels - 1, differing);
  endtask

  // core reset in the middle of a burst, then a register read in the first cycle after it
  task automatic reset_test();
    logic [31:0] value;
    bit err;
    int unsigned taken_in_reset;
    taken_in_reset = 0;
    for (int l = 0; l < NumLanes; l++) begin
      for (int s = 0; s < SLOTS; s++) lane_queue[l].push_back(random_dump(l * SLOTS + s, next_tag++));
    end
    idle(30);
    rst_n = 1'b0;
    // the lanes are in the same reset, so their dumps are gone
    for (int l = 0; l < NumLanes; l++) lane_queue[l].delete();
    for (int n = 0; n < 20; n++) begin
      @(negedge clk);
      for (int l = 0; l < NumLanes; l++) lane_queue[l].push_back(random_dump(l * SLOTS, next_tag++));
      if (lane_ready != '0 || dump_valid || prompt_valid || upd_valid || reg_rsp.ready) taken_in_reset++;
      for (int l = 0; l < NumLanes; l++) lane_queue[l].delete();
    end
    check(taken_in_reset == 0, $sformatf("%0d cycles of handshakes in reset", taken_in_reset));
    forwarded.delete();
    prompts.delete();
    updates.delete();
    mask_all();
    reg_req = '{valid: 1'b1, write: 1'b0, addr: WIN_DUMP + REG_ADDR_W'('h028), wdata: '0,
                 wstrb: '0};
    rst_n = 1'b1;
    do @(negedge clk); while (!reg_rsp.ready);
    check(!reg_rsp.err && reg_rsp.rdata == 32'h000f_ffff, $sformatf(
          "first read after reset: err %0d data 0x%08x", reg_rsp.err, reg_rsp.rdata));
    reg_req = '0;
    reg_read('h008, value);
    check(value == 0, $sformatf("DUMPS_FORWARDED %0d after reset", value));
    reg_write('h000, 1);
    burst_test(1'b0);
  endtask

  // synchronization: a lane and signal model, and the model of the synchronization chapter
  typedef struct {
    bit              on;
    int unsigned     mode;
    bit              data;
    int unsigned     confirm;
    int unsigned     len;
    int unsigned     loss;
    int unsigned     bits;
    int unsigned     thresh;
    bit [127:0]      code;
    int unsigned     periods;
    int              t;
    int              j;
    bit              pol;
    bit              data_sign;
    int unsigned     p;
    gen_t            gen;
    longint unsigned base;
    int unsigned     period;
    int unsigned     lane_periods;
    int unsigned     in_int;
    longint          acc;
    bit              first_due;
    bit              pend;
    longint unsigned pend_apply;
    gen_t            pend_gen;
    bit              pend_len_vld;
    int unsigned     pend_len;
    bit              pend_sec_vld;
    int unsigned     pend_sec;
    bit              commit_due;
    int unsigned     aligned_starts;
    int unsigned     misaligned_starts;
    bit              alternate;
    int unsigned     lost;
    int unsigned     gained;
    int unsigned     verifications;
  } sig_t;

  typedef struct {
    bit          row;
    bit          restart;
    gen_t        gen;
    int unsigned prev_p;
    bit          known;
    int unsigned g_next;
    bit          align_pending;
    int unsigned align_index;
    bit          synced;
    bit          pol;
    int unsigned pos_next;
    int unsigned count;
    bit          verify;
    int unsigned unchecked;
    bit          prev_valid;
    bit          prev_sign;
    int unsigned rounds;
    bit [127:0]  pmask;
    bit [127:0]  nmask;
    int unsigned hist[20];
  } sync_m;

  sig_t        sig[NumChannels];
  sync_m       sm[NumChannels];
  bit          sm_flag[NumChannels];
  int unsigned model_gained = 0;
  int unsigned model_lost = 0;

  function automatic bit [127:0] full_mask(int unsigned len);
    bit [127:0] m;
    m = '0;
    for (int i = 0; i < int'(len); i++) m[i] = 1'b1;
    return m;
  endfunction

  // returns the sync result of one dump and updates the model state
  function automatic void model_sync(dump_t d, output bit on, output bit synced, output bit verify,
                                     output bit cycle_end, output bit sec_post,
                                     output int unsigned sec_index);
    int c;
    sync_m st;
    sync_m nx;
    sig_t cf;
    bit gen_change, restart, in_sync, usable, periods_known, gidx_known, align, sign, raw, rel;
    int unsigned n, gidx, len, pos_closed;
    c = d.chan;
    st = sm[c];
    cf = sig[c];
    len = cf.len;
    on = cf.mode != 0;
    sec_post = 0;
    sec_index = 0;
    sign = d.acc[TapP].i[31];
    gen_change = st.row && st.gen != d.gen;
    restart = !st.row || st.restart || d.flags.first || gen_change;
    in_sync = on && !restart && st.synced;
    periods_known = d.flags.first || st.row;
    n = d.flags.first ? 1 : (d.period_count - st.prev_p) % 256;
    gidx_known = d.flags.first || gen_change || (st.row && !st.restart && st.known);
    gidx = (d.flags.first || gen_change) ? 0 : st.g_next;
    align = st.row && !st.restart && !d.flags.first && !gen_change && st.align_pending;
    usable = periods_known && n == 1 && !d.flags.invalid && !d.flags.truncated;
    raw = sign ^ (cf.mode == 1 && cf.code[gidx]);
    rel = raw ^ (cf.mode == 1 && cf.code[st.pos_next]);
    nx = '{default: 0};
    nx.row = 1;
    nx.gen = d.gen;
    nx.prev_p = d.period_count % 256;
    nx.known = gidx_known && periods_known && n <= 20;
    if (len == 0) len = 1;
    if (align) nx.g_next = (st.align_index + (n == 0 ? 0 : n - 1)) % len;
    else nx.g_next = (gidx + n) % len;
    nx.prev_sign = sign;
    nx.prev_valid = usable;
    if (in_sync) begin
      bit checked;
      bit bit_start;
      bit mismatch;
      bit start;
      checked = periods_known && !d.flags.invalid && !d.flags.truncated && !align;
      bit_start = (cf.mode == 2 || cf.data) && st.pos_next == 0;
      nx.synced = 1;
      nx.pol = st.pol;
      nx.count = st.count;
      nx.unchecked = st.unchecked;
      mismatch = 0;
      start = 0;
      // a bit start sets the polarity, truncated or not
      if (bit_start && periods_known && !d.flags.invalid && !align) nx.pol = rel;
      if (checked) begin
        if (!bit_start) mismatch = rel != st.pol;
        if (mismatch) nx.count = st.count + 1;
        else if (st.count != 0) nx.count = st.count - 1;
        if (!bit_start) begin
          nx.unchecked = 0;
        end else if (st.unchecked == 7) begin
          nx.unchecked = 0;
          start = 1;
        end else begin
          nx.unchecked = st.unchecked + 1;
        end
      end
      nx.pos_next = (st.pos_next + n) % len;
      nx.verify = start || (st.verify && nx.pos_next != len - 1);
      if (start) sig[c].verifications++;
      if (checked && mismatch && nx.count >= cf.loss) begin
        model_lost++;
        sig[c].lost++;
        nx.verify = 0;
        nx.unchecked = 0;
        nx.synced = 0;
        nx.pol = 0;
        nx.count = 0;
        nx.pos_next = 0;
        if (cf.mode == 1) begin
          nx.pmask = full_mask(len);
          nx.nmask = full_mask(len);
        end
      end
    end else if (on && cf.mode == 1) begin
      bit [127:0] pb, nb, pk, nk, pr, nr, alive;
      int unsigned alive_count, where;
      bit pw, nw;
      pb = restart ? full_mask(len) : st.pmask;
      nb = restart ? full_mask(len) : st.nmask;
      if (usable && gidx_known) begin
        for (int i = 0; i < 128; i++) begin
          pk[i] = pb[i] && i < int'(len) && cf.code[i] == raw;
          nk[i] = nb[i] && i < int'(len) && cf.code[i] != raw;
        end
        pw = pk[len-1];
        nw = nk[len-1];
        pr = '0;
        nr = '0;
        for (int i = 1; i < int'(len); i++) begin
          pr[i] = pk[i-1];
          nr[i] = nk[i-1];
        end
        pr[0] = pw || (cf.data && nw);
        nr[0] = nw || (cf.data && pw);
      end else begin
        pr = full_mask(len);
        nr = full_mask(len);
      end
      alive = pr | nr;
      alive_count = 0;
      where = 0;
      for (int i = 127; i >= 0; i--) begin
        if (alive[i]) begin
          alive_count++;
          where = i;
        end
      end
      if (alive_count == 0) begin
        nx.pmask = full_mask(len);
        nx.nmask = full_mask(len);
        nx.count = 0;
      end else begin
        nx.pmask = pr;
        nx.nmask = nr;
        nx.count = 0;
        if (alive_count == 1 && usable && gidx_known) begin
          nx.count = restart ? 1 : (st.count == 15 ? 15 : st.count + 1);
        end
      end
      if (nx.count != 0 && nx.count >= cf.confirm && nx.known) begin
        model_gained++;
        sig[c].gained++;
        nx.synced = 1;
        nx.pol = !pr[where];
        nx.count = 0;
        nx.pos_next = where;
        nx.align_pending = 1;
        nx.align_index = where == len - 1 ? 0 : where + 1;
        sec_post = 1;
        sec_index = nx.align_index;
        nx.pmask = '0;
        nx.nmask = '0;
      end
    end else if (on && cf.mode == 2) begin
      bit bit_restart;
      bit round_done;
      int unsigned rounds;
      bit_restart = restart || !usable;
      for (int k = 0; k < 20; k++) nx.hist[k] = bit_restart ? 0 : st.hist[k];
      rounds = bit_restart ? 0 : st.rounds;
      round_done = 0;
      if (!bit_restart) begin
        if (st.prev_valid && sign != st.prev_sign && st.pos_next < 20 && st.hist[st.pos_next] != 63)
          nx.hist[st.pos_next] = st.hist[st.pos_next] + 1;
        round_done = st.pos_next == len - 1;
        if (round_done) rounds = st.rounds + 1;
      end
      nx.rounds = rounds;
      nx.pos_next = bit_restart ? 0 : (round_done ? 0 : st.pos_next + 1);
      if (round_done && rounds == cf.bits) begin
        int unsigned peak, peak_bin;
        bit margin;
        peak = 0;
        peak_bin = 0;
        for (int k = 0; k < int'(len); k++) if (nx.hist[k] > peak) begin
          peak = nx.hist[k];
          peak_bin = k;
        end
        margin = peak >= cf.thresh;
        for (int k = 0; k < int'(len); k++) if (k != peak_bin && 2 * nx.hist[k] > peak) margin = 0;
        for (int k = 0; k < 20; k++) nx.hist[k] = 0;
        nx.rounds = 0;
        if (margin) begin
          model_gained++;
          sig[c].gained++;
          nx.synced = 1;
          nx.pol = sign;
          nx.count = 0;
          nx.pos_next = peak_bin == 0 ? 0 : len - peak_bin;
        end
      end
    end
    synced = nx.synced;
    verify = nx.verify;
    cycle_end = nx.synced && nx.pos_next == cf.len - 1;
    sm[c] = nx;
    sm_flag[c] = nx.synced;
  endfunction

  // the posting rule with synchronization on
  function automatic void model_post_sync(dump_t d);
    int c;
    posted_m cur;
    bit on, synced, verify, cycle_end, sec_post;
    int unsigned sec_index, target, post_periods;
    c = d.chan;
    model_sync(d, on, synced, verify, cycle_end, sec_post, sec_index);
    cur = posted[c];
    if (d.flags.first) cur = '{known: 1'b1, gen: d.gen, periods: 1, phase: 0};
    else if (cur.gen != d.gen) cur.known = 1'b0;
    cur.gen = d.gen;
    post_periods = 0;
    target = synced && !verify ? sig[c].periods : 1;
    if (on && chan_state[c].cfg_enable && !(cur.known && cur.periods == target && cur.phase == 0)) begin
      if (cur.known && cur.periods == 1) begin
        if (cycle_end) post_periods = target;
      end else begin
        post_periods = 1;
      end
    end
    if (!on) begin
      int unsigned n, ph;
      n = chan_state[c].cfg_periods;
      ph = chan_state[c].cfg_phase;
      if (chan_state[c].cfg_enable && !(cur.known && cur.periods == n && cur.phase == ph)) begin
        if (n == 1 || !(cur.known && cur.periods == 1)) post_periods = 1;
        else if (d.period_count % n == (ph + n - 1) % n) post_periods = n;
      end
    end
    if (post_periods != 0 || sec_post) begin
      update_t u;
      int unsigned lead;
      u = '0;
      lead = d.samples / 2;
      if (lead == 0) lead = 1;
      if (lead > T_APPLY) lead = T_APPLY;
      u.chan = d.chan;
      u.gen = d.gen;
      u.apply_index = d.index + lead;
      u.intctl_vld = post_periods != 0;
      u.int_periods = PERIODS_W'(post_periods);
      u.sec_vld = sec_post;
      u.sec_index = SEC_IDX_W'(sec_index);
      expected_updates.push_back(u);
      model_posts++;
      if (post_periods != 0) begin
        cur.known = 1'b1;
        cur.periods = post_periods;
        cur.phase = (on || post_periods == 1) ? 0 : chan_state[c].cfg_phase;
      end
    end
    posted[c] = cur;
  endfunction

  task automatic sync_configure(int c, int unsigned mode, bit data, int unsigned confirm,
                                int unsigned len, int unsigned loss, int unsigned bits,
                                int unsigned thresh, bit [127:0] code, int unsigned periods);
    reg_write('h300 + 4 * c, synccfg(mode, data, confirm, len - 1, loss, bits, thresh));
    for (int w = 0; w < 4; w++) reg_write('h800 + 16 * c + 4 * w, code[32*w+:32]);
    reg_write('h100 + 4 * c, (1 << 16) | periods);
    sig[c].mode = mode;
    sig[c].data = data;
    sig[c].confirm = confirm;
    sig[c].len = len;
    sig[c].loss = loss;
    sig[c].bits = bits;
    sig[c].thresh = thresh;
    sig[c].code = code;
    sig[c].periods = periods;
    chan_state[c].cfg_periods = periods;
    chan_state[c].cfg_phase = 0;
    chan_state[c].cfg_enable = 1'b1;
    sm[c].restart = 1'b1;
  endtask

  // one code period of every active channel
  task automatic sync_step();
    forwarded.delete();
    forwarded_sync.delete();
    for (int c = 0; c < NumChannels; c++) begin
      sig_t s;
      longint unsigned epoch;
      bit close, truncated, sec_set;
      int v;
      int unsigned sec_value;
      s = sig[c];
      if (!s.on) continue;
      // the period that ends now, as the generator wipes it
      v = s.pol ? -1 : 1;
      if (s.data_sign) v = -v;
      if (s.mode == 1) begin
        if (s.code[s.t]) v = -v;
        if (s.code[s.j]) v = -v;
      end
      s.acc += v * 1000;
      s.in_int++;
      s.p++;
      epoch = s.base + longint'(s.p) * s.period;
      close = 1'b0;
      truncated = 1'b0;
      sec_set = 1'b0;
      sec_value = 0;
      if (s.commit_due) begin
        s.commit_due = 1'b0;
        s.gen++;
        close = 1'b1;
        truncated = s.in_int < s.lane_periods;
        sec_set = 1'b1;
        sec_value = 0;
        s.pend = 1'b0;
      end else if (s.pend && epoch >= s.pend_apply) begin
        s.pend = 1'b0;
        if (s.pend_len_vld) begin
          close = 1'b1;
          truncated = s.in_int < s.lane_periods;
          s.lane_periods = s.pend_len;
        end
        if (s.pend_sec_vld && s.pend_gen == s.gen) begin
          sec_set = 1'b1;
          sec_value = s.pend_sec;
        end
      end
      if (s.in_int >= s.lane_periods) close = 1'b1;
      // advance the signal and the generator to the period that starts now
      s.t = (s.t + 1) % s.len;
      s.j = sec_set ? sec_value : (s.j + 1) % s.len;
      if (s.t == 0 && (s.mode == 2 || s.data)) s.data_sign = s.alternate ? !s.data_sign : 1'($urandom_range(1));
      if (close) begin
        dump_t d;
        d = random_dump(c, 0);
        d.gen = s.gen;
        d.index = epoch;
        d.period_count = s.p;
        d.samples = DUMP_LEN_W'(s.in_int * s.period);
        d.flags = '0;
        d.flags.first = s.first_due;
        d.flags.truncated = truncated;
        d.acc[TapP].i = 32'(s.acc);
        // every long dump of a synced channel ends where a multiple of its length of the cycle ends
        if (!truncated && s.in_int > 1 && s.mode != 0) begin
          if (s.t % s.in_int == 0) s.aligned_starts++;
          else s.misaligned_starts++;
        end
        s.first_due = 1'b0;
        s.in_int = 0;
        s.acc = 0;
        lane_queue[c / SLOTS].push_back(d);
      end
      sig[c] = s;
    end
    wait_lanes_empty();
    foreach (forwarded[n]) begin
      check(forwarded_sync[n] == sm_flag[forwarded[n].chan], $sformatf(
            "channel %0d forwarded with sync %0d, model %0d", forwarded[n].chan, forwarded_sync[n],
            sm_flag[forwarded[n].chan]));
      model_post_sync(forwarded[n]);
    end
    idle(30);
    wait_updates_drained();
    while (updates.size() != 0) begin
      update_t u;
      update_t want;
      int c;
      u = updates.pop_front();
      c = u.chan;
      if (expected_updates.size() == 0) begin
        check(1'b0, $sformatf("unexpected update for channel %0d", c));
        continue;
      end
      want = expected_updates.pop_front();
      check(u === want, $sformatf(
            "sync update ch %0d: len %0d/%0d sec %0d/%0d apply %0d, model ch %0d len %0d/%0d sec %0d/%0d apply %0d",
            c, u.intctl_vld, u.int_periods, u.sec_vld, u.sec_index, u.apply_index, want.chan,
            want.intctl_vld, want.int_periods, want.sec_vld, want.sec_index, want.apply_index));
      sig[c].pend = 1'b1;
      sig[c].pend_apply = u.apply_index;
      sig[c].pend_gen = u.gen;
      sig[c].pend_len_vld = u.intctl_vld;
      sig[c].pend_len = u.int_periods;
      sig[c].pend_sec_vld = u.sec_vld;
      sig[c].pend_sec = u.sec_index;
    end
    check(expected_updates.size() == 0, $sformatf("%0d sync updates missing", expected_updates.size()));
    expected_updates.delete();
  endtask

  function automatic void sig_start(int c, int unsigned t0, bit pol, int unsigned period);
    sig[c] = '{default: 0};
    sig[c].on = 1'b1;
    sig[c].t = t0;
    sig[c].pol = pol;
    sig[c].period = period;
    sig[c].base = longint'($urandom) << 3;
    sig[c].lane_periods = 1;
    sig[c].gen = $urandom;
    sig[c].first_due = 1'b1;
    sm[c] = '{default: 0};
    sm_flag[c] = 1'b0;
    posted[c] = '{default: 0};
    chan_state[c] = '{default: 0};
  endfunction

  // Counter timing: the dump is taken in cycle t, its counter event falls in t + delay, and a
  // read presented in cycle p samples in p + 1, so it counts the event when p >= t + delay.
  bit take_seen;
  int unsigned take_cycle;

  always @(negedge clk) begin
    if (rst_n && lane_valid[0] && lane_ready[0]) begin
      take_seen = 1'b1;
      take_cycle = cycle;
    end
  end

  task automatic counter_case(int unsigned offset, int unsigned delay, int unsigned read_after,
                              dump_t d, string name);
    logic [31:0] count_before;
    logic [31:0] count_after;
    int unsigned pushed;
    reg_read(offset, count_before);
    idle(2);
    take_seen = 1'b0;
    lane_queue[0].push_back(d);
    pushed = cycle;
    repeat (read_after) @(negedge clk);
    reg_read(offset, count_after);
    check(take_seen && take_cycle == pushed + 1, $sformatf("%s: dump taken in cycle %0d, pushed in %0d",
                                                           name, take_cycle, pushed));
    check(count_after == count_before + (pushed + read_after + 1 >= pushed + 1 + delay ? 1 : 0), $sformatf(
          "%s: read presented %0d cycles after the push reads %0d, %0d before", name,
          read_after, count_after, count_before));
    idle(12);
  endtask

  task automatic counter_timing_test();
    dump_t d;
    logic [31:0] value;
    gen_t next_gen;
    rst_n = 1'b0;
    idle(5);
    rst_n = 1'b1;
    idle(3);
    foreach (lane_queue[l]) lane_queue[l].delete();
    dump_ready_percent = 100;
    upd_ready_percent = 100;
    upd_ready_every = 0;
    prompt_hold = 1'b0;
    // channel 5 posts a length of one at every dump of a new generation, so every dump takes
    // the next generation rather than a random one that could repeat
    reg_write('h100 + 4 * 5, (1 << 16) | 1);
    next_gen = gen_t'($urandom);
    for (int k = 0; k <= 8; k++) begin
      d = random_dump(5, 1000 + k);
      d.flags = '0;
      d.gen = next_gen++;
      counter_case('h008, 1, k, d, "DUMPS_FORWARDED");
      d = random_dump(5, 2000 + k);
      d.flags = '0;
      d.gen = next_gen++;
      counter_case('h010, 6, k, d, "INTCTL_POSTS");
    end

    // with the update port held, the third post of a channel replaces the second
    upd_ready_percent = 0;
    for (int k = 4; k <= 8; k++) begin
      for (int n = 0; n < 2; n++) begin
        d = random_dump(5, 3000 + 10 * k + n);
        d.flags = '0;
        d.gen = next_gen++;
        lane_queue[0].push_back(d);
        idle(14);
      end
      d = random_dump(5, 3000 + 10 * k + 2);
      d.flags = '0;
      d.gen = next_gen++;
      counter_case('h014, 6, k, d, "INTCTL_DEFERRED");
      upd_ready_percent = 100;
      idle(20);
      upd_ready_percent = 0;
    end
    upd_ready_percent = 100;
    idle(20);

    // prompt records of channel 5 into a held ring: 34 kept, then each record is dropped
    reg_write('h000, 1);
    prompt_hold = 1'b1;
    for (int n = 0; n < 34; n++) begin
      d = random_dump(5, 4000 + n);
      d.flags = '0;
      d.gen = next_gen++;
      lane_queue[0].push_back(d);
      idle(8);
    end
    reg_read('h004, value);
    for (int k = 0; k <= 4; k++) begin
      d = random_dump(5, 5000 + k);
      d.flags = '0;
      d.gen = next_gen++;
      counter_case('h00C, 2, k, d, "PROMPT_DROPS");
    end
    prompt_hold = 1'b0;
    reg_write('h000, 0);
    idle(60);
    updates.delete();
    prompts.delete();
    forwarded.delete();
    forwarded_sync.delete();
    forwarded_cycle.delete();
    reg_write('h100 + 4 * 5, 1);
  endtask

  localparam int unsigned SyncSteps = 1000;
  localparam int unsigned SlipStep = 400;

  // INTCFG is read in the cycle after a dump's take and a write acts from the second cycle
  // after its request U, so a dump taken in U + 1 is the first to use it (interface
  // specification, Register access timing). A first dump with period count 0 posts two
  // periods at phase 1 when it reads ENABLE set, and nothing when it reads it clear.
  localparam int ConfigReadAfterTake = 1;
  localparam int WriteActsAfterRequest = 2;

  task automatic intcfg_take_test();
    int c;
    c = 20;
    dump_ready_percent = 100;
    upd_ready_percent = 100;
    upd_ready_every = 0;
    reg_write('h300 + 4 * c, 32'h0);
    for (int offset = -2; offset <= 0; offset++) begin
      dump_t       d;
      int unsigned updates_before;
      int unsigned posts;
      bit          expect_post;
      reg_write('h100 + 4 * c, 32'h1);
      wait_lanes_empty();
      wait_updates_drained();
      d = random_dump(c, 64'h5000 + 64'(offset + 2));
      d.flags = '0;
      d.flags.first = 1'b1;
      d.period_count = 0;
      updates_before = updates.size();
      fork
        begin
          repeat (2) @(negedge clk);
          lane_queue[c / SLOTS].push_back(d);
        end
        begin
          repeat (2 + offset) @(negedge clk);
          reg_write('h100 + 4 * c, (1 << 16) | (1 << 8) | 2);
        end
      join
      idle(40);
      check(longint'(reg_request_cycle) - longint'(lane_take_cycle) == offset, $sformatf(
            "INTCFG request %0d cycles from the take, planned %0d", longint'(reg_request_cycle) -
            longint'(lane_take_cycle), offset));
      posts = 0;
      for (int n = updates_before; n < updates.size(); n++) begin
        if (updates[n].chan == chan_t'(c) && updates[n].intctl_vld && updates[n].int_periods == 2) posts++;
      end
      expect_post = offset + WriteActsAfterRequest <= ConfigReadAfterTake;
      check(posts == (expect_post ? 1 : 0), $sformatf(
            "INTCFG written %0d cycles from a take: %0d posts of two periods, the rule gives %0d",
            offset, posts, expect_post ? 1 : 0));
      $display("INTCFG written with its request %0d cycles from a take: %0d posts", offset, posts);
    end
    reg_write('h100 + 4 * c, 32'h1);
  endtask

  task automatic sync_test();
    bit [127:0] code20;
    bit [127:0] code10;
    bit [127:0] code128a;
    bit [127:0] code128b;
    logic [31:0] value;
    int unsigned synced_at[NumChannels];
    int unsigned slip_lost[2];
    int unsigned lost_at[2];
    string code20_text;
    string code10_text;
    code20_text = "00000100110101001110";
    code10_text = "0000110101";
    rst_n = 1'b0;
    idle(5);
    rst_n = 1'b1;
    idle(3);
    for (int l = 0; l < NumLanes; l++) lane_queue[l].delete();
    updates.delete();
    expected_updates.delete();
    model_posts = 0;
    for (int c = 0; c < NumChannels; c++) begin
      sig[c] = '{default: 0};
      sm[c] = '{default: 0};
      sm_flag[c] = 1'b0;
      last_forward[c] = -1000;
    end
    // the 20-bit code 00000100110101001110, first bit applied to period 0
    code20 = '0;
    for (int i = 0; i < 20; i++) code20[i] = code20_text[i] == "1";
    code10 = '0;
    for (int i = 0; i < 10; i++) code10[i] = code10_text[i] == "1";
    code128a = {$urandom, $urandom, $urandom, $urandom};
    code128b = {$urandom, $urandom, $urandom, $urandom};
    // 20-bit code, mid-sequence, inverted
    sig_start(0, 13, 1'b1, 600);
    sync_configure(0, 1, 0, 2, 20, 3, 0, 0, code20, 4);
    // 10-bit code carrying data bits
    sig_start(14, 4, 1'b0, 520);
    sync_configure(14, 1, 1, 2, 10, 3, 0, 0, code10, 10);
    // 128-bit codes, both polarities
    sig_start(28, 77, 1'b0, 700);
    sync_configure(28, 1, 0, 2, 128, 3, 0, 0, code128a, 16);
    sig_start(29, 5, 1'b1, 650);
    sync_configure(29, 1, 0, 3, 128, 3, 0, 0, code128b, 8);
    // bit sync on 50 bit/s data with 1 ms periods, then 20 ms integrations
    sig_start(42, 0, 1'b0, 540);
    sig[42].t = 11;
    sync_configure(42, 2, 0, 0, 20, 3, 10, 3, '0, 20);
    // bit sync at 20 ms on alternating data, whose bit edges move by half a bit later
    sig_start(43, 0, 1'b1, 560);
    sig[43].t = 4;
    sig[43].alternate = 1'b1;
    sync_configure(43, 2, 0, 0, 20, 3, 10, 3, '0, 20);
    // 10-bit code with data at 10 periods, whose code position jumps later
    sig_start(15, 6, 1'b0, 530);
    sig[15].alternate = 1'b1;
    sync_configure(15, 1, 1, 2, 10, 3, 0, 0, code10, 10);
    // sync off: today's behaviour with INTCFG alone
    sig_start(56, 0, 1'b0, 560);
    sig[56].len = 1;
    reg_write('h100 + 4 * 56, (1 << 16) | (2 << 8) | 5);
    chan_state[56].cfg_periods = 5;
    chan_state[56].cfg_phase = 2;
    chan_state[56].cfg_enable = 1'b1;
    // 20-bit code with a commit in the middle of the search
    sig_start(70, 2, 1'b0, 610);
    sync_configure(70, 1, 0, 2, 20, 2, 0, 0, code20, 5);
    for (int c = 0; c < NumChannels; c++) synced_at[c] = 0;
    lost_at = '{0, 0};

    for (int step = 0; step < SyncSteps; step++) begin
      if (step == 6) sig[70].commit_due = 1'b1;
      // a half-cycle slip inverts the prompts of the 20-bit channel: sync is lost and found again
      if (step == 200) sig[0].pol = !sig[0].pol;
      // While integrating over whole cycles, the bit edges of channel 43 move by half a bit and
      // the code of channel 15 by one period. Only a verification can find either.
      if (step == SlipStep) begin
        check(sm_flag[43] && sig[43].lane_periods == 20 && sm_flag[15] &&
              sig[15].lane_periods == 10, "channels 43 and 15 synced on whole cycles before the slip");
        sig[43].t = (sig[43].t + 10) % 20;
        sig[15].t = (sig[15].t + 1) % 10;
        slip_lost[0] = sig[43].lost;
        slip_lost[1] = sig[15].lost;
      end
      sync_step();
      for (int c = 0; c < NumChannels; c++) begin
        if (sig[c].on && sm_flag[c] && synced_at[c] == 0) synced_at[c] = step;
      end
      // long dumps across the moved edges are counted from the loss on
      if (step >= SlipStep && sig[43].lost != slip_lost[0] && lost_at[0] == 0) begin
        lost_at[0] = step;
        sig[43].aligned_starts = 0;
        sig[43].misaligned_starts = 0;
      end
      if (step >= SlipStep && sig[15].lost != slip_lost[1] && lost_at[1] == 0) begin
        lost_at[1] = step;
        sig[15].aligned_starts = 0;
        sig[15].misaligned_starts = 0;
      end
    end

    // the loss is found by the first verification after the slip, within 9 cycles
    check(lost_at[0] != 0 && lost_at[0] - SlipStep <= 9 * 20, $sformatf(
          "channel 43: bit sync lost %0d periods after the slip", lost_at[0] - SlipStep));
    check(lost_at[1] != 0 && lost_at[1] - SlipStep <= 9 * 10, $sformatf(
          "channel 15: secondary sync lost %0d periods after the slip", lost_at[1] - SlipStep));
    check(sig[43].gained >= 2 && sig[15].gained >= 2 && sig[43].verifications >= 2 &&
          sig[15].verifications >= 2, $sformatf(
          "channels 43 and 15: %0d and %0d gains, %0d and %0d verifications", sig[43].gained,
          sig[15].gained, sig[43].verifications, sig[15].verifications));
    $display("sync: slip found after %0d and %0d periods, %0d and %0d verifications",
             lost_at[0] - SlipStep, lost_at[1] - SlipStep, sig[43].verifications,
             sig[15].verifications);

    // finish any verification in progress, so that every synced channel runs its length again
    for (int step = 0; step < 40; step++) begin
      bit busy;
      busy = 1'b0;
      foreach (sig[c]) if (sig[c].on && (sm[c].verify || sig[c].pend)) busy = 1'b1;
      if (!busy) break;
      sync_step();
    end

    // the lane runs the configured lengths with the generator on the received secondary code
    foreach (sig[c]) begin
      if (!sig[c].on || sig[c].mode == 0) continue;
      check(sm_flag[c], $sformatf("channel %0d not synced at the end", c));
      check(sig[c].lane_periods == sig[c].periods, $sformatf("channel %0d runs %0d periods, configured %0d",
                                                            c, sig[c].lane_periods, sig[c].periods));
      if (sig[c].mode == 1) begin
        check(sig[c].j == sig[c].t, $sformatf("channel %0d: generator index %0d, signal %0d", c,
                                             sig[c].j, sig[c].t));
      end
      check(sig[c].aligned_starts > 5 && sig[c].misaligned_starts == 0, $sformatf(
            "channel %0d: %0d aligned and %0d misaligned long dumps", c, sig[c].aligned_starts,
            sig[c].misaligned_starts));
      $display("sync: channel %0d synced at period %0d, %0d aligned long dumps", c, synced_at[c],
               sig[c].aligned_starts);
    end
    check(sig[56].lane_periods == 5, "the channel without sync runs INTCFG's length");
    check(model_lost >= 1, $sformatf("%0d losses of sync in the model", model_lost));
    reg_read('h018, value);
    check(value == model_gained, $sformatf("SYNC_GAINED %0d, model %0d", value, model_gained));
    reg_read('h01C, value);
    check(value == model_lost, $sformatf("SYNC_LOST %0d, model %0d", value, model_lost));
    reg_read('h500, value);
    check(value == {30'b0, sm[0].pol, sm[0].synced}, $sformatf("SYNC_STATUS[0] 0x%08x", value));
    $display("synchronization: %0d gained, %0d lost, %0d records", model_gained, model_lost, model_posts);
  endtask

  function automatic void mask_all();
    for (int c = 0; c < NumChannels; c++) mask[c] = 1'b1;
  endfunction

  initial begin
    for (int c = 0; c < NumChannels; c++) mask[c] = 1'b1;
    for (int c = 0; c < NumChannels; c++) last_forward[c] = -1000;
    round = '0;
    reg_req = '0;
    lane_valid = '0;
    lane_dump = '0;
    dump_ready = 1'b1;
    prompt_ready = 1'b1;
    upd_ready = 1'b1;
    rst_n = 1'b0;
    idle(5);
    rst_n = 1'b1;
    idle(3);

    register_checks();

    // collection at full rate, prompts on
    reg_write('h000, 1);
    burst_test(1'b0);
    set_mask(1);
    burst_test(1'b0);
    backpressure_test(600);

    // the prompt FIFO held full never slows collection
    set_mask(0);
    reg_write('h000, 32'h8000_0001);
    irq_count = 0;
    prompt_hold = 1'b1;
    burst_test(1'b1);

    begin
      logic [31:0] value;
      reg_read('h008, value);
      check(value == NumChannels, $sformatf("DUMPS_FORWARDED %0d after a clear", value));
    end

    // integration control
    reg_write('h000, 32'h8000_0000);
    intctl_test();
    residue_test(40);
    lead_test();
    queue_test();
    reset_test();

    // no two dumps of one channel closer than the hazard window
    hazard_test(100);
    hazard_test(35);
    short_code_test(400);

    // one channel's configuration leaves every other channel's records and dumps unchanged
    isolation_test();

    // the event cycle of each counter
    counter_timing_test();

    // secondary-code and bit synchronization
    sync_test();

    // INTCFG written a cycle before, in and after the cycle in which a dump reads it
    intcfg_take_test();
    $display("channel spacing: %0d forwarded dumps checked, closest %0d cycles", spacing_checks,
             closest_spacing);
    $display("prompt FIFO: %0d cycles and %0d records against its cycle rule, %0d differ",
             fifo_cycles, fifo_offers, fifo_errors);
    check(fifo_errors == 0 && fifo_offers > 0, "prompt FIFO cycles follow the rule");

    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
