package csh_tb_env2_pkg;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h4353_4847;

  // register offsets not named in the shared address class
  localparam logic [19:0] ADDR_IRQ_STATUS = 20'h00018;
  localparam logic [19:0] ADDR_IRQ_SET = 20'h0001C;
  localparam logic [19:0] ADDR_IRQ_OUT = 20'h00020;
  localparam logic [19:0] ADDR_DUMP_CTRL = 20'h05000;
  localparam logic [19:0] ADDR_PROMPT_DROPS = 20'h0500C;
  localparam logic [19:0] ADDR_LATE_START = 20'h08010;
  localparam int RING_WR = 'h0C;
  localparam int RING_RD = 'h10;
  localparam int RING_CTRL = 'h14;
  localparam int RING_STATUS = 'h18;
  localparam int RING_DROPS = 'h1C;

  localparam int IRQ_MEAS_WRITTEN = 0;
  localparam int IRQ_PROMPT_WRITTEN = 2;
  localparam int IRQ_PROMPT_DROPPED = 3;
  localparam int IRQ_RING_ERROR = 5;
  localparam int IRQ_BAND_FAULT = 6;
  localparam int IRQ_COMMIT_ERROR = 9;

  function automatic longint prompt_power(prompt_rec_t p);
    return longint'(p.p_i) * longint'(p.p_i) + longint'(p.p_q) * longint'(p.p_q);
  endfunction

  // first sample of a dump
  function automatic longint dump_first_sample(prompt_rec_t p);
    return longint'(p.index) - longint'(p.samples);
  endfunction

  function automatic void finish();
    if (checks == 0) fail("no check ran");
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $display("TEST PASSED");
  endfunction

  // one measurement record as read from the ring
  class csh_meas_rec;
    meas_header_t header;
    meas_entry_t  entry[];
  endclass

  // the shared environment with a prompt check that accepts records missing
  // from the ring, and with the prompt records kept per channel for the tests
  class csh_env2 extends csh_env;
    prompt_rec_t prompt_wait[$];
    prompt_rec_t chan_prompts[int][$];
    int          prompt_matched;
    int          prompt_missing;
    bit          ring_read[3];
    csh_meas_rec meas_log[$];

    function new(virtual csh_axil_if axil, virtual csh_axi_wr_if axi,
                 virtual csh_band_io band_io[], virtual csh_misc_io pins, int channels);
      super.new(axil, axi, band_io, pins, channels);
      ring_read = '{1'b1, 1'b1, 1'b0};
    endfunction

    // a fresh model after a core reset, with the sample files loaded again
    function void restart_model();
      model = new(num_chan, num_bands);
      for (int b = 0; b < num_bands; b++) model.bands[b].load($sformatf("band_%0d.bin", b));
      board = new(model);
      prompt_wait.delete();
      chan_prompts.delete();
      meas_log.delete();
      meas_ring.rd = 0;
      prompt_ring.rd = 0;
    endfunction

    // samples of a dump taken while its band was in an unpredictable state
    function bit dump_fuzzy(csh_chan_model m, prompt_rec_t p);
      int b;
      longint first;
      b = int'(m.active.band);
      if (b >= num_bands) return 1'b0;
      first = dump_first_sample(p);
      for (int k = 0; k < model.bands[b].fuzzy_from.size(); k++) begin
        if (first <= model.bands[b].fuzzy_to[k] && longint'(p.index) > model.bands[b].fuzzy_from[k])
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit prompt_same(csh_chan_model m, prompt_rec_t expected, prompt_rec_t got);
      if (expected.flags.invalid && dump_fuzzy(m, expected)) begin
        expected.p_i = '0;
        expected.p_q = '0;
        got.p_i = '0;
        got.p_q = '0;
      end
      return expected === got;
    endfunction

    function void check_prompt(prompt_rec_t got);
      int c;
      bit matched;
      string detail;
      csh_chan_model keep[$];
      c = int'(got.chan);
      checks++;
      if (c >= model.num_chan) begin
        fail($sformatf("prompt record for channel %0d: %s", c, prompt_str(got)));
        return;
      end
      matched = 1'b0;
      detail = "";
      for (int h = 0; h < model.cand[c].size(); h++) begin
        csh_chan_model m = model.cand[c][h];
        prompt_rec_t skipped[$];
        while (m.prompt_q.size() > 0 && longint'(m.prompt_q[0].index) < longint'(got.index)) begin
          skipped.push_back(m.prompt_q.pop_front());
        end
        if (m.prompt_q.size() > 0 && prompt_same(m, m.prompt_q[0], got)) begin
          void'(m.prompt_q.pop_front());
          keep.push_back(m);
          // records skipped by the first hypothesis that still holds count as missing
          if (!matched) begin
            foreach (skipped[k]) begin
              $display("prompt record expected and not in the ring: %s", prompt_str(skipped[k]));
            end
            prompt_missing += skipped.size();
          end
          matched = 1'b1;
        end else if (m.prompt_q.size() > 0) begin
          detail = {detail, $sformatf("\n  [%s] expected %s", m.tag, prompt_str(m.prompt_q[0]))};
        end else begin
          detail = {detail, $sformatf("\n  [%s] expected nothing", m.tag)};
        end
      end
      if (!matched) begin
        fail($sformatf("prompt record mismatch\n  got %s%s", prompt_str(got), detail));
        return;
      end
      model.cand[c] = keep;
      prompt_matched++;
    endfunction

    function void compare_prompts();
      while (prompt_wait.size() > 0 && longint'(prompt_wait[0].index) < model.next_round - 1) begin
        check_prompt(prompt_wait.pop_front());
      end
    endfunction

    function void take_prompt2(logic [63:0] w[]);
      prompt_rec_t p;
      p = {w[3], w[2], w[1], w[0]};
      checks++;
      if (p.rtype != RecPrompt) fail($sformatf("prompt ring record type %h", p.rtype));
      prompt_records++;
      prompt_wait.push_back(p);
      chan_prompts[int'(p.chan)].push_back(p);
    endfunction

    function void take_meas2(logic [63:0] w[]);
      csh_meas_rec rec;
      rec = new();
      rec.header = {w[1], w[0]};
      rec.entry = new[num_chan];
      foreach (rec.entry[c]) begin
        rec.entry[c] = {w[2+5*c+4], w[2+5*c+3], w[2+5*c+2], w[2+5*c+1], w[2+5*c]};
      end
      meas_log.push_back(rec);
      take_meas(w);
    endfunction

    task automatic read_ring2(int r, csh_ring ring);
      logic [31:0] wr;
      int words;
      host.read_ok(csh_regs::ring(r, RING_WR), wr);
      if (longint'(wr) >= ring.size_bytes) begin
        fail($sformatf("%s ring WR %0d outside size %0d", ring.name, wr, ring.size_bytes));
        return;
      end
      words = ring.record_bytes / 8;
      while (ring.rd != longint'(wr)) begin
        logic [63:0] w[];
        w = new[words];
        for (int k = 0; k < words; k++) w[k] = ring_word(ring, ring.rd, k);
        if (r == 0) take_meas2(w);
        else take_prompt2(w);
        ring.rd = (ring.rd + ring.record_bytes) % ring.size_bytes;
        ring.records++;
      end
      host.write_ok(csh_regs::ring(r, RING_RD), 32'(ring.rd));
    endtask

    virtual task automatic poll();
      if (ring_read[0]) read_ring2(0, meas_ring);
      if (ring_read[1]) read_ring2(1, prompt_ring);
      compare_prompts();
    endtask

    // the COMMIT write alone, for a shadow row written earlier
    task automatic commit_write(int c, chan_cfg_t cfg, commit_cmd_e cmd = CmdCommit,
                                bit no_delay = 1'b1);
      logic [1:0] resp;
      host.write(csh_regs::commit(), 32'(c) | (cmd == CmdDisableNow ? 32'h100 : 32'h0), resp,
                 4'hF, no_delay);
      check(resp == RESP_OKAY, $sformatf("commit of channel %0d answered %0d", c, resp));
      model.commit(c, cmd, cfg, host.last_hs_cycle - round0_cycle,
                   host.last_resp_cycle - round0_cycle);
      check(host.last_resp_cycle - host.last_hs_cycle <= 40 + 8,
            $sformatf("commit of channel %0d answered after %0d cycles", c,
                      host.last_resp_cycle - host.last_hs_cycle));
    endtask

    // The shared model forks a commit into two neighbouring passes only. A command
    // that acts at every pass (disable now, a start index in the past) can be taken
    // at any pass between the write handshake and the answer, so one hypothesis is
    // made here for every pass of that window, with the model's own margin.
    function void spread_take(int c, longint hs_cycle, longint bresp_cycle);
      csh_chan_model spread[$];
      longint first;
      longint last;
      first = (hs_cycle - TAKE_MARGIN - longint'(c % SLOTS) + SLOTS - 1) / SLOTS;
      last = (bresp_cycle + TAKE_MARGIN - longint'(c % SLOTS)) / SLOTS + 1;
      for (int h = 0; h < model.cand[c].size(); h++) begin
        csh_chan_model m;
        m = model.cand[c][h];
        for (longint r = first; r <= last; r++) begin
          csh_chan_model x;
          x = (r == last) ? m : m.clone($sformatf("t%0d", r - first));
          x.take_round = r;
          spread.push_back(x);
        end
      end
      model.cand[c] = spread;
    endfunction

    // shadow row and COMMIT write, with every pass of the take window a hypothesis
    task automatic commit_spread(int c, chan_cfg_t cfg, commit_cmd_e cmd = CmdCommit);
      if (cmd == CmdCommit) write_shadow(c, cfg);
      commit_write(c, cfg, cmd);
      spread_take(c, host.last_hs_cycle - round0_cycle, host.last_resp_cycle - round0_cycle);
    endtask

    // first code epoch at or after round after, from the model's live state,
    // for a channel running at a constant code rate without slews
    function longint next_epoch(int c, longint after);
      csh_chan_model m;
      longint length;
      longint phase;
      longint step;
      longint r;
      longint k;
      m = model.cand[c][0];
      if (m.state != ChTracking && m.state != ChPreroll) return -1;
      if (m.epoch_next && after <= model.next_round) return model.next_round;
      length = (longint'(m.active.code.len_m1) + 1) <<< 32;
      phase = (longint'(m.chip) <<< 32) + longint'(m.code_frac);
      step = longint'(m.code_freq);
      r = model.next_round;
      forever begin
        // samples r to r + k - 1 finish the period, so r + k starts the next one
        k = (length - phase + step - 1) / step;
        if (r + k >= after) return r + k;
        phase = phase + k * step - length;
        r = r + k;
      end
    endfunction

    task automatic wait_cycle(longint target);
      while (cycle < target) begin
        @(posedge host.vif.clk);
      end
    endtask

    task automatic expect_read(logic [19:0] addr, logic [1:0] resp_expected, output logic [31:0] data,
                               input string what = "");
      logic [1:0] resp;
      host.read(addr, data, resp);
      check(resp == resp_expected, $sformatf("read %h %s answered %0d, expected %0d", addr, what,
                                             resp, resp_expected));
    endtask

    task automatic expect_write(logic [19:0] addr, logic [31:0] data, logic [1:0] resp_expected,
                                input logic [3:0] strb = 4'hF, input string what = "");
      logic [1:0] resp;
      host.write(addr, data, resp, strb);
      check(resp == resp_expected, $sformatf("write %h = %h %s answered %0d, expected %0d", addr,
                                             data, what, resp, resp_expected));
    endtask

    task automatic read_value(logic [19:0] addr, logic [31:0] expected, input logic [31:0] mask = '1,
                              input string what = "");
      logic [31:0] data;
      host.read_ok(addr, data);
      check((data & mask) == (expected & mask),
            $sformatf("%s at %h reads %h, expected %h (mask %h)", what, addr, data, expected, mask));
    endtask

    task automatic enable_prompts();
      host.write_ok(ADDR_DUMP_CTRL, 32'd1);
    endtask

    // after the core reset: bands started and tied, prompts, rings, interrupts and epochs on
    task automatic bring_up(longint epoch_offset, longint period);
      fork
        start_band(0);
        start_band(1);
      join
      enable_prompts();
      setup_ring(0, meas_ring);
      setup_ring(1, prompt_ring);
      host.write_ok(csh_regs::irq_enable(), 32'h3FFF);
      for (int b = 0; b < num_bands; b++) tie_band(b, bands[b].seg_start.size() - 1);
      set_epochs(start_index[0] + epoch_offset, period);
    endtask

    // stops the background ring reads and lets a read in progress finish
    task automatic pause_polling();
      poll_rings = 1'b0;
      wait_cycles(SLOTS * 8);
    endtask

    task automatic chan_status(int c, output logic [31:0] status);
      host.read_ok(csh_regs::chan_status(c), status);
    endtask

    // configuration of a plan entry, as start_plan commits it
    function chan_cfg_t plan_config(int p);
      sat_t s;
      longint start_round;
      s = sats[plan[p].sat];
      start_round = start_index[s.band] + longint'(plan[p].start_us) * 4092 / 100;
      return sat_config(plan[p].sat, start_round, plan[p].tap_off);
    endfunction

    function int plan_of(int c);
      foreach (plan[p]) if (plan[p].chan == c) return p;
      return -1;
    endfunction

    // commits from the plan, every channel started at its plan offset from the band start
    task automatic start_plan(int skip_chan = -1);
      foreach (plan[p]) begin
        chan_cfg_t cfg;
        longint start_round;
        sat_t s;
        if (plan[p].chan == skip_chan) continue;
        s = sats[plan[p].sat];
        start_round = start_index[s.band] + longint'(plan[p].start_us) * 4092 / 100;
        cfg = sat_config(plan[p].sat, start_round, plan[p].tap_off);
        cfg.loop_reset = 1'b1;
        commit(plan[p].chan, cfg);
      end
    endtask
  endclass
endpackage
