`timescale 1ns / 1ps

module tb_ring_dma;
  import csh_pkg::*;

  parameter bit LargeBuild = 1'b1;
  parameter int unsigned Watchdog = 2_000_000;

  localparam int unsigned NumBands = LargeBuild ? 3 : 2;
  localparam int unsigned NumLanes = LargeBuild ? 6 : 2;
  localparam int unsigned NumChannels = NumLanes * 14;
  localparam int unsigned Rings = 3;

  // record lengths in 64-bit words, from the record formats
  localparam int unsigned MeasWords = 2 + 5 * NumChannels;
  localparam int unsigned SmallWords = 4;
  localparam int unsigned AcqWords = 5;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam logic [1:0] DecErr = 2'b11;

  // the clock starts low without an edge at time 0, which would wake the falling-edge
  // processes before the random streams are seeded
  logic clk = 1'b0;
  logic rst_n;

  round_t                     round;
  logic [31:0]                epoch_count;
  logic [NumBands-1:0]        band_fault;
  reg_req_t                   reg_req;
  reg_rsp_t                   reg_rsp;
  logic                       meas_hold;
  logic                       meas_rd_en;
  slot_t                      meas_rd_slot;
  meas_entry_t [NumLanes-1:0] meas_rd_data;
  logic                       prompt_valid;
  prompt_rec_t                prompt;
  logic                       prompt_ready;
  logic                       acq_valid;
  acq_rec_t                   acq;
  logic                       acq_ready;

  logic        awvalid;
  logic        awready;
  logic [3:0]  awid;
  logic [39:0] awaddr;
  logic [7:0]  awlen;
  logic [2:0]  awsize;
  logic [1:0]  awburst;
  logic [3:0]  awcache;
  logic [2:0]  awprot;
  logic        wvalid;
  logic        wready;
  logic [63:0] wdata;
  logic [7:0]  wstrb;
  logic        wlast;
  logic        bvalid;
  logic        bready;
  logic [3:0]  bid;
  logic [1:0]  bresp;

  logic irq_meas_written;
  logic irq_meas_skipped;
  logic irq_prompt_written;
  logic irq_ring_error;

  csh_ring_dma #(
    .NumBands (NumBands),
    .NumLanes (NumLanes)
  ) dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .round_i              (round),
    .epoch_count_i        (epoch_count),
    .band_fault_i         (band_fault),
    .reg_req_i            (reg_req),
    .reg_rsp_o            (reg_rsp),
    .meas_hold_o          (meas_hold),
    .meas_rd_en_o         (meas_rd_en),
    .meas_rd_slot_o       (meas_rd_slot),
    .meas_rd_data_i       (meas_rd_data),
    .prompt_valid_i       (prompt_valid),
    .prompt_i             (prompt),
    .prompt_ready_o       (prompt_ready),
    .acq_valid_i          (acq_valid),
    .acq_i                (acq),
    .acq_ready_o          (acq_ready),
    .m_axi_awvalid_o      (awvalid),
    .m_axi_awready_i      (awready),
    .m_axi_awid_o         (awid),
    .m_axi_awaddr_o       (awaddr),
    .m_axi_awlen_o        (awlen),
    .m_axi_awsize_o       (awsize),
    .m_axi_awburst_o      (awburst),
    .m_axi_awcache_o      (awcache),
    .m_axi_awprot_o       (awprot),
    .m_axi_wvalid_o       (wvalid),
    .m_axi_wready_i       (wready),
    .m_axi_wdata_o        (wdata),
    .m_axi_wstrb_o        (wstrb),
    .m_axi_wlast_o        (wlast),
    .m_axi_bvalid_i       (bvalid),
    .m_axi_bready_o       (bready),
    .m_axi_bid_i          (bid),
    .m_axi_bresp_i        (bresp),
    .irq_meas_written_o   (irq_meas_written),
    .irq_meas_skipped_o   (irq_meas_skipped),
    .irq_prompt_written_o (irq_prompt_written),
    .irq_ring_error_o     (irq_ring_error)
  );

  always #1 clk = ~clk;

  // the test sequence changes reset and its settings at a falling edge, and the falling-edge
  // processes take them from the rising edge before, so that none of them depends on the
  // order in which processes wake at one edge
  logic rst_seen_n;

  always @(posedge clk) begin
    rst_seen_n <= rst_n;
  end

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

  function automatic logic [63:0] mix(input logic [63:0] x);
    x = x ^ (x >> 33);
    x = x * 64'hFF51_AFD7_ED55_8CCD;
    x = x ^ (x >> 33);
    x = x * 64'hC4CE_B9FE_1A85_EC53;
    return x ^ (x >> 33);
  endfunction

  // every process draws from its own stream, so no draw depends on the order in which
  // processes wake at one edge (simulators order them differently)
  logic [63:0] random_fault;
  logic [63:0] random_ready;
  logic [63:0] random_lane;
  logic [63:0] random_memory;
  logic [63:0] random_prompt;
  logic [63:0] random_acq;
  logic [63:0] random_software;

  function automatic logic [63:0] next_random(inout logic [63:0] state);
    state = state + 64'h9E37_79B9_7F4A_7C15;
    return mix(state);
  endfunction

  function automatic int unsigned pick(inout logic [63:0] state, input int unsigned low,
                                       input int unsigned high);
    return low + int'(next_random(state) % (64'(high) - 64'(low) + 64'd1));
  endfunction

  // ring configuration, as software sets it
  logic [39:0] cfg_base[Rings];
  logic [31:0] cfg_size[Rings];
  int unsigned rec_words[Rings];

  function automatic int ring_of(input logic [39:0] a);
    for (int r = 0; r < Rings; r++) begin
      if (a >= cfg_base[r] && a < cfg_base[r] + 40'(cfg_size[r])) return r;
    end
    return -1;
  endfunction

  // time base: rounds of 14 cycles, epochs when enabled
  bit          epochs_on;
  int unsigned epoch_period;
  logic [47:0] round_index;
  int unsigned slot_count;

  always @(negedge clk) begin
    if (!rst_seen_n) begin
      slot_count  <= 0;
      round_index <= '0;
    end else begin
      slot_count <= slot_count == 13 ? 0 : slot_count + 1;
      if (slot_count == 13) round_index <= round_index + 1;
    end
  end

  bit          epochs_on_q;
  int unsigned epoch_period_q;

  always @(posedge clk) begin
    epochs_on_q    <= epochs_on;
    epoch_period_q <= epoch_period;
  end

  always_comb begin
    round.index      = round_index;
    round.slot       = slot_t'(slot_count);
    round.start      = rst_n && slot_count == 0;
    round.meas_epoch = epochs_on_q && epoch_period_q != 0 && (round_index % epoch_period_q) == 0;
  end

  // epoch count is the number of the epoch in its own round
  always @(negedge clk) begin
    if (!rst_seen_n) begin
      epoch_count <= '0;
    end else if (round.start && round.meas_epoch) begin
      epoch_count <= epoch_count + 1;
    end
  end

  // band faults, random pulses
  int unsigned fault_rate;
  int unsigned fault_rate_q;

  always @(posedge clk) begin
    fault_rate_q <= fault_rate;
  end

  always @(negedge clk) begin
    for (int b = 0; b < NumBands; b++) begin
      band_fault[b] <= rst_seen_n && pick(random_fault, 0, 999) < fault_rate_q;
    end
  end

  // fake lanes: entries latched at an epoch round while the ring does not hold, stable two rounds on
  logic [47:0] lane_epoch;
  bit          lane_valid;

  function automatic logic [63:0] entry_word(input int lane, input int slot, input logic [47:0] ep,
                                             input int k);
    return mix({ep[31:0], 8'(lane), 8'(slot), 8'(k), 8'h5E});
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= 1'b0;
    end else if (round.start && round.meas_epoch && !meas_hold) begin
      lane_epoch <= round.index;
      lane_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (meas_rd_en) begin
      check(meas_hold, "lane read only while held");
      for (int l = 0; l < NumLanes; l++) begin
        meas_entry_t e;
        if (lane_valid && round.index >= lane_epoch + 2) begin
          for (int k = 0; k < 5; k++) e[64*k+:64] = entry_word(l, int'(meas_rd_slot), lane_epoch, k);
        end else begin
          // entries are still being written: a read now returns garbage
          for (int k = 0; k < 5; k++) e[64*k+:64] = next_random(random_lane);
        end
        meas_rd_data[l] <= e;
      end
    end else begin
      meas_rd_data <= 'x;
    end
  end

  // AXI slave memory model
  logic [63:0] mem[logic [36:0]];

  typedef struct {
    logic [39:0] addr;
    int          beats;
    int          done;
    logic [1:0]  resp;
    int          ring;
  } burst_t;

  burst_t      aw_queue[$];
  burst_t      b_queue[$];
  int          b_wait[$];
  int unsigned aw_rate;
  int unsigned w_rate;
  int unsigned aw_rate_q;
  int unsigned w_rate_q;
  int unsigned b_delay_max;
  int          inject_ring;
  int          inject_skip;
  logic [1:0]  inject_code;
  int          outstanding;
  int          max_outstanding;
  int unsigned bursts_seen;
  int unsigned page_cuts;
  int unsigned end_cuts;
  logic [39:0] err_addr[Rings];
  bit          err_seen[Rings];
  int unsigned ring_bursts[Rings];
  // the directed case of a stop drives the prompt port and the responses itself
  bit          manual_prompt;
  bit          manual_b;

  // unread region that no beat may touch, [rd, wr_seen)
  logic [31:0] sw_rd[Rings];
  logic [31:0] sw_wr_seen[Rings];

  function automatic bit in_unread(input int r, input logic [31:0] off);
    logic [31:0] rd;
    logic [31:0] wr;
    rd = sw_rd[r];
    wr = sw_wr_seen[r];
    if (rd == wr) return 1'b0;
    if (rd < wr) return off >= rd && off < wr;
    return off >= rd || off < wr;
  endfunction

  always @(posedge clk) begin
    aw_rate_q <= aw_rate;
    w_rate_q  <= w_rate;
  end

  always @(negedge clk) begin
    awready <= rst_seen_n && pick(random_ready, 0, 99) < aw_rate_q;
    wready  <= rst_seen_n && pick(random_ready, 0, 99) < w_rate_q;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      b_queue.delete();
      b_wait.delete();
      outstanding = 0;
    end else begin
      if (awvalid && awready) begin
        burst_t b;
        logic [39:0] last_byte;
        b.addr  = awaddr;
        b.beats = int'(awlen) + 1;
        b.done  = 0;
        b.ring  = ring_of(awaddr);
        b.resp  = Okay;
        last_byte = awaddr + 40'(8 * b.beats - 1);
        check(awid == 0 && awsize == 3'd3 && awburst == 2'b01, "burst attributes");
        check(awcache == 4'b0011 && awprot == 3'b000, "cache and protection attributes");
        check(awlen <= 8'd15, "at most 16 beats");
        check(awaddr[2:0] == 3'b000, "aligned burst");
        check(awaddr[39:12] == last_byte[39:12], $sformatf("burst at %010h crosses 4 KiB", awaddr));
        check(b.ring >= 0, $sformatf("burst at %010h outside every ring", awaddr));
        if (b.ring >= 0) begin
          check(last_byte < cfg_base[b.ring] + 40'(cfg_size[b.ring]), "burst crosses the ring end");
          if (last_byte + 1 == cfg_base[b.ring] + 40'(cfg_size[b.ring])) end_cuts++;
        end
        if (last_byte[11:0] == 12'hFFF && b.beats < 16) page_cuts++;
        if (inject_ring == b.ring && inject_code != Okay) begin
          if (inject_skip == 0) begin
            b.resp = inject_code;
            inject_code = Okay;
            err_addr[b.ring] = b.addr;
            err_seen[b.ring] = 1'b1;
          end else begin
            inject_skip--;
          end
        end
        aw_queue.push_back(b);
        bursts_seen++;
        if (b.ring >= 0) ring_bursts[b.ring]++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      if (wvalid && wready) begin
        check(aw_queue.size() != 0, "write beat follows its address");
        if (aw_queue.size() != 0) begin
          logic [39:0] a;
          int r;
          a = aw_queue[0].addr + 40'(8 * aw_queue[0].done);
          r = aw_queue[0].ring;
          check(wstrb == 8'hFF, "all strobes on");
          check(wlast == (aw_queue[0].done == aw_queue[0].beats - 1), "last beat flagged");
          if (r >= 0) begin
            check(!in_unread(r, 32'(a - cfg_base[r])), $sformatf(
                  "beat at ring %0d offset %0d lands in unread data", r, a - cfg_base[r]));
          end
          if (aw_queue[0].resp == Okay) mem[a[39:3]] = wdata;
          aw_queue[0].done++;
          if (aw_queue[0].done == aw_queue[0].beats) begin
            b_queue.push_back(aw_queue[0]);
            b_wait.push_back(pick(random_memory, 0, b_delay_max));
            void'(aw_queue.pop_front());
          end
        end
      end
      if (bvalid && bready) begin
        void'(b_queue.pop_front());
        void'(b_wait.pop_front());
        outstanding--;
      end
      for (int i = 0; i < b_wait.size(); i++) begin
        if (b_wait[i] > 0) b_wait[i]--;
      end
    end
  end

  // a response is shown once its delay ran out, and held until taken
  int b_ring;

  // written pulses, one per retired record
  int unsigned meas_written_pulses;
  int unsigned prompt_written_pulses;

  always @(posedge clk) begin
    if (!rst_n) begin
      meas_written_pulses = 0;
      prompt_written_pulses = 0;
    end else begin
      if (irq_meas_written) meas_written_pulses++;
      if (irq_prompt_written) prompt_written_pulses++;
    end
  end

  always @(negedge clk) begin
    if (!rst_seen_n) begin
      bvalid <= 1'b0;
      bresp  <= Okay;
      bid    <= '0;
    end else if (manual_b) begin
      // driven by the directed case
    end else if (b_queue.size() != 0 && b_wait[0] == 0) begin
      bvalid <= 1'b1;
      bresp  <= b_queue[0].resp;
      bid    <= '0;
      b_ring <= b_queue[0].ring;
    end else begin
      bvalid <= 1'b0;
      bresp  <= 'x;
    end
  end

  always @(posedge clk) begin
    if (rst_n && bvalid) check(bready, "responses always taken");
  end

  // expected records, an independent model of the ring rules
  typedef struct {
    logic [63:0] words[];
    logic [47:0] id;
    bit          maybe;
  } record_t;

  record_t     expect_q[Rings][$];
  logic [31:0] model_resv[Rings];
  logic [31:0] model_rd[Rings];
  bit          model_enable[Rings];
  bit          model_stopped[Rings];
  int unsigned offered[Rings];
  int unsigned model_drops[Rings];
  int unsigned consumed[Rings];
  int unsigned maybe_lost[Rings];
  int unsigned model_skips;
  int unsigned skips_since_written;
  logic [7:0]  fault_acc;
  int unsigned meas_admitted;
  int unsigned hold_rise_due;

  // cycles of the counted events, for the cycle in which a register read sees them
  int unsigned skip_log[$];
  int unsigned drop_log[Rings][$];
  int unsigned drop_base[Rings];
  bit          drop_timing_on;
  int unsigned reads_this_record;
  bit          prev_hold;

  function automatic bit model_fits(input int r);
    logic [31:0] used;
    used = model_resv[r] >= model_rd[r] ? model_resv[r] - model_rd[r] :
        model_resv[r] + cfg_size[r] - model_rd[r];
    return 64'(used) + 64'(8 * rec_words[r]) + 64'd8 <= 64'(cfg_size[r]);
  endfunction

  function automatic bit model_writable(input int r);
    return model_enable[r] && !model_stopped[r] && cfg_size[r] != 0 && model_fits(r);
  endfunction

  task automatic model_offer(input int r, input record_t rec);
    offered[r]++;
    if (model_writable(r)) begin
      expect_q[r].push_back(rec);
      model_resv[r] = (model_resv[r] + 32'(8 * rec_words[r])) % cfg_size[r];
    end else begin
      model_drops[r]++;
      if (drop_timing_on) drop_log[r].push_back(cycle);
    end
  endtask

  // register writes seen by the model at the edge they take effect
  bit          reg_note_valid;
  int          reg_note_ring;
  int          reg_note_index;
  logic [31:0] reg_note_value;

  // monitor: register effects, then offered records, then responses, as the design orders them
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_acc = '0;
      prev_hold = 1'b0;
      hold_rise_due = 0;
    end else begin
      if (reg_rsp.ready && reg_note_valid) begin
        if (!reg_rsp.err) begin
          if (reg_note_index == 4) model_rd[reg_note_ring] = reg_note_value;
          if (reg_note_index == 5) model_enable[reg_note_ring] = reg_note_value[0];
        end
        reg_note_valid = 1'b0;
      end

      if (prompt_valid && prompt_ready) begin
        record_t rec;
        rec.words = new[SmallWords];
        for (int k = 0; k < SmallWords; k++) rec.words[k] = prompt[64*k+:64];
        rec.id = prompt.index;
        rec.maybe = 1'b0;
        model_offer(1, rec);
      end
      if (acq_valid && acq_ready) begin
        record_t rec;
        logic [AcqWords-1:0][63:0] acq_words;
        rec.words = new[AcqWords];
        acq_words = acq;
        for (int k = 0; k < AcqWords; k++) rec.words[k] = acq_words[k];
        rec.id = acq_words[0][47:0];
        rec.maybe = 1'b0;
        model_offer(2, rec);
      end

      // measurement epoch
      if (round.start && round.meas_epoch) begin
        logic [7:0] faults;
        faults = fault_acc | 8'(band_fault);
        // a skipped epoch keeps collecting faults for the next header
        if (meas_hold) fault_acc = faults;
        else fault_acc = '0;
        if (meas_hold) begin
          model_skips++;
          skip_log.push_back(cycle);
          if (skips_since_written != 16'hFFFF) skips_since_written++;
          check(irq_meas_skipped, "skipped epoch pulses its interrupt");
        end else begin
          record_t rec;
          meas_header_t h;
          check(!irq_meas_skipped, "no skip pulse on a taken epoch");
          h = '0;
          h.index = round.index;
          h.rtype = RecMeas;
          h.skipped = 16'(skips_since_written);
          h.band_fault = faults;
          h.channels = 8'(NumChannels);
          h.epoch_count = epoch_count;
          rec.words = new[MeasWords];
          rec.words[0] = h[63:0];
          rec.words[1] = h[127:64];
          for (int c = 0; c < NumChannels; c++) begin
            for (int k = 0; k < 5; k++) begin
              rec.words[2+5*c+k] = entry_word(c / 14, c % 14, round.index, k);
            end
          end
          rec.id = round.index;
          rec.maybe = 1'b0;
          if (model_writable(0)) begin
            skips_since_written = 0;
            meas_admitted++;
            hold_rise_due = 4;
            reads_this_record = 0;
          end
          model_offer(0, rec);
        end
      end else begin
        fault_acc = fault_acc | 8'(band_fault);
        check(!irq_meas_skipped, "skip pulse only at an epoch");
      end

      // hold rises within three cycles of a taken epoch and falls after the last lane read
      if (meas_rd_en) reads_this_record++;
      if (hold_rise_due != 0) begin
        if (meas_hold) hold_rise_due = 0;
        else if (--hold_rise_due == 0) check(1'b0, "hold rises after a taken epoch");
      end
      prev_hold = meas_hold;
      if (!meas_hold && prev_hold) begin
        check(reads_this_record == NumChannels, $sformatf(
              "hold falls after all %0d entries were read, not %0d", NumChannels, reads_this_record));
      end

      // an error response stops its ring from the next edge on
      if (bvalid && bready && bresp != Okay) begin
        int r;
        r = b_ring;
        if (r >= 0 && !model_stopped[r]) begin
          model_stopped[r] = 1'b1;
          foreach (expect_q[r][i]) expect_q[r][i].maybe = 1'b1;
          check(irq_ring_error, "error response raises the error pulse");
        end
      end
    end
  end

  // A read answered in cycle A returns MEAS_SKIPS with the epochs skipped up to A - 3, and DROPS
  // with the records dropped up to A - 4. The edge counts show that reads fell on both sides of
  // each boundary.
  int unsigned skips_edge_in;
  int unsigned skips_edge_out;
  int unsigned drops_edge_in;
  int unsigned drops_edge_out;

  function automatic int unsigned count_upto(const ref int unsigned log[$], input longint last);
    int unsigned n;
    n = 0;
    foreach (log[i]) if (longint'(log[i]) <= last) n++;
    return n;
  endfunction

  function automatic bit logged_at(const ref int unsigned log[$], input longint at);
    foreach (log[i]) if (longint'(log[i]) == at) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && reg_rsp.ready && reg_req.valid && !reg_req.write) begin
      if (reg_req.addr == 20'h040C0) begin
        int unsigned expected;
        expected = count_upto(skip_log, longint'(cycle) - 3);
        check(reg_rsp.rdata == expected, $sformatf(
              "MEAS_SKIPS read answered at cycle %0d is %0d, expected %0d", cycle, reg_rsp.rdata,
              expected));
        if (logged_at(skip_log, longint'(cycle) - 3)) skips_edge_in++;
        if (logged_at(skip_log, longint'(cycle) - 2)) skips_edge_out++;
      end
      for (int r = 0; r < Rings; r++) begin
        if (drop_timing_on && reg_req.addr == ring_reg(r, 7)) begin
          int unsigned expected;
          expected = drop_base[r] + count_upto(drop_log[r], longint'(cycle) - 4);
          check(reg_rsp.rdata == expected, $sformatf(
                "ring %0d DROPS read answered at cycle %0d is %0d, expected %0d", r, cycle,
                reg_rsp.rdata, expected));
          if (logged_at(drop_log[r], longint'(cycle) - 4)) drops_edge_in++;
          if (logged_at(drop_log[r], longint'(cycle) - 3)) drops_edge_out++;
        end
      end
    end
  end

  // register bus
  task automatic reg_access(input logic write, input logic [19:0] addr, input logic [31:0] wdata,
                            input logic [3:0] wstrb, output logic [31:0] rdata, output logic err);
    int waited;
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    reg_req.wstrb = wstrb;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 64) begin
        check(1'b0, $sformatf("register %05h not answered within 64 cycles", addr));
        break;
      end
    end while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    err = reg_rsp.err;
    @(negedge clk);
    reg_req = '0;
    @(posedge clk);
    check(!reg_rsp.ready, "one answer per request");

    // return on a falling edge: callers set up stimulus and model state next, and a blocking
    // write at the rising edge would race the design and the monitors
    @(negedge clk);
  endtask

  function automatic logic [19:0] ring_reg(input int r, input int index);
    return 20'h04000 + 20'(r * 'h40) + 20'(index * 4);
  endfunction

  // The measurement decision (chapter, Record sources) is made in the first cycle from the
  // epoch round's first cycle on that is not one of the two cycles after a pointer change of
  // ring 0, and an admitted record raises meas_hold_o in the cycle after it. An RD or SIZE write
  // with its request in cycle U reaches the ring in U + 2. Each epoch is judged 12 cycles after
  // its first cycle, when every write that can delay it has been answered.
  localparam int unsigned WriteReachesRing = 2;
  localparam int unsigned ChangeHold = 2;
  int unsigned ring0_changes[$];
  int unsigned epoch_firsts[$];
  int unsigned hold_rises[$];
  int unsigned change_due;
  bit          change_pending;
  bit          request_seen;
  bit          hold_seen;
  bit          decision_check_on;
  int unsigned decision_delays[4];

  // a pointer change in one of the ChangeHold cycles before c holds the decision off c
  function automatic bit held_in(input int unsigned c);
    foreach (ring0_changes[i]) begin
      if (ring0_changes[i] < c && ring0_changes[i] + ChangeHold >= c) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ring0_changes.delete();
      epoch_firsts.delete();
      hold_rises.delete();
      change_pending = 1'b0;
      request_seen = 1'b0;
      hold_seen = 1'b0;
    end else begin
      if (reg_req.valid && !request_seen && reg_req.write &&
          (reg_req.addr == ring_reg(0, 4) || reg_req.addr == ring_reg(0, 2))) begin
        change_due = cycle + WriteReachesRing;
        change_pending = 1'b1;
      end
      request_seen = reg_req.valid;
      if (reg_rsp.ready && change_pending) begin
        if (!reg_rsp.err) ring0_changes.push_back(change_due);
        change_pending = 1'b0;
      end
      if (round.start && round.meas_epoch && !meas_hold && decision_check_on) begin
        epoch_firsts.push_back(cycle);
      end
      if (meas_hold && !hold_seen) hold_rises.push_back(cycle);
      hold_seen = meas_hold;
      if (epoch_firsts.size() != 0 && cycle == epoch_firsts[0] + 12) begin
        int unsigned first;
        int unsigned decision;
        first = epoch_firsts.pop_front();
        decision = first;
        while (held_in(decision)) decision++;
        foreach (hold_rises[i]) begin
          if (hold_rises[i] >= first && hold_rises[i] <= first + 12) begin
            check(hold_rises[i] == decision + 1, $sformatf(
                  "epoch at cycle %0d: meas_hold_o rose in cycle %0d, the decision rule gives %0d",
                  first, hold_rises[i], decision + 1));
            if (decision - first < 4) decision_delays[decision - first]++;
          end
        end
      end
      while (ring0_changes.size() != 0 && ring0_changes[0] + 64 < cycle) void'(ring0_changes.pop_front());
      while (hold_rises.size() != 0 && hold_rises[0] + 64 < cycle) void'(hold_rises.pop_front());
    end
  end

  // an RD write of ring 0 with its request in the current cycle, which must find the bus idle
  task automatic rd_write_now(input logic [31:0] value);
    reg_note_ring = 0;
    reg_note_index = 4;
    reg_note_value = value;
    reg_note_valid = 1'b1;
    reg_req.valid = 1'b1;
    reg_req.write = 1'b1;
    reg_req.addr  = ring_reg(0, 4);
    reg_req.wdata = value;
    reg_req.wstrb = 4'hF;
    do @(posedge clk); while (!reg_rsp.ready);
    check(!reg_rsp.err, "RD write of ring 0 refused");
    @(negedge clk);
    reg_req = '0;
    @(negedge clk);
  endtask

  task automatic reg_write(input int r, input int index, input logic [31:0] value,
                           input bit expect_err = 1'b0, input logic [3:0] strb = 4'hF);
    logic [31:0] ignored;
    logic err;
    reg_note_ring = r;
    reg_note_index = index;
    reg_note_value = value;
    reg_note_valid = 1'b1;
    reg_access(1'b1, ring_reg(r, index), value, strb, ignored, err);
    check(err == expect_err, $sformatf("ring %0d register %0d write err %0b", r, index, err));
  endtask

  task automatic reg_read(input int r, input int index, output logic [31:0] value);
    logic err;
    reg_access(1'b0, ring_reg(r, index), '0, '0, value, err);
    check(!err, $sformatf("ring %0d register %0d read", r, index));
  endtask

  task automatic expect_reg(input int r, input int index, input logic [31:0] value, input string what);
    logic [31:0] got;
    reg_read(r, index, got);
    check(got == value, $sformatf("%s: ring %0d register %0d reads %08h, expected %08h", what, r,
                                  index, got, value));
  endtask

  // software: take every record between RD and WR, check it, move RD on
  task automatic consume(input int r, input int max_records = 1000);
    logic [31:0] wr;
    int taken;
    reg_read(r, 3, wr);
    sw_wr_seen[r] = wr;
    taken = 0;
    while (sw_rd[r] != wr && taken < max_records) begin
      logic [63:0] got[];
      logic [31:0] off;
      bit matched;
      got = new[rec_words[r]];
      off = sw_rd[r];
      for (int k = 0; k < rec_words[r]; k++) begin
        logic [39:0] a;
        a = cfg_base[r] + 40'(off);
        got[k] = mem.exists(a[39:3]) ? mem[a[39:3]] : 'x;
        off = off + 8 == cfg_size[r] ? 0 : off + 8;
      end
      matched = 1'b0;
      while (expect_q[r].size() != 0) begin
        record_t e;
        e = expect_q[r].pop_front();
        if (got[0][47:0] !== e.id && e.maybe) begin
          maybe_lost[r]++;
          continue;
        end
        for (int k = 0; k < rec_words[r]; k++) begin
          check(got[k] === e.words[k], $sformatf(
                "ring %0d record %0d word %0d is %016h, expected %016h", r, consumed[r], k, got[k],
                e.words[k]));
        end
        matched = 1'b1;
        break;
      end
      check(matched, $sformatf("ring %0d record at offset %0d was expected", r, sw_rd[r]));
      consumed[r]++;
      taken++;
      sw_rd[r] = off;
      reg_write(r, 4, sw_rd[r]);
    end
  endtask

  // sources
  int unsigned prompt_rate;
  int unsigned acq_rate;
  int unsigned prompt_sent;
  int unsigned acq_sent;
  bit          sources_on[Rings];

  bit          prompt_pending;
  bit          acq_pending;
  int unsigned prompt_rate_q;
  int unsigned acq_rate_q;
  bit          sources_on_q[Rings];

  always @(posedge clk) begin
    prompt_pending <= prompt_valid && !prompt_ready;
    acq_pending    <= acq_valid && !acq_ready;
    prompt_rate_q  <= prompt_rate;
    acq_rate_q     <= acq_rate;
    sources_on_q   <= sources_on;
  end

  always @(negedge clk) begin
    if (!rst_seen_n) begin
      prompt_valid <= 1'b0;
    end else if (manual_prompt) begin
      // driven by the directed case
    end else if (prompt_pending) begin
      // held until taken
    end else if (sources_on_q[1] && pick(random_prompt, 0, 999) < prompt_rate_q) begin
      prompt_rec_t p;
      for (int k = 0; k < SmallWords; k++) p[64*k+:64] = next_random(random_prompt);
      p.index = 48'h1_0000_0000 + 48'(prompt_sent);
      p.rtype = RecPrompt;
      prompt <= p;
      prompt_valid <= 1'b1;
      prompt_sent++;
    end else begin
      prompt_valid <= 1'b0;
      prompt <= 'x;
    end
  end

  always @(negedge clk) begin
    if (!rst_seen_n) begin
      acq_valid <= 1'b0;
    end else if (acq_pending) begin
    end else if (sources_on_q[2] && pick(random_acq, 0, 999) < acq_rate_q) begin
      logic [AcqWords-1:0][63:0] a;
      for (int k = 0; k < AcqWords; k++) a[k] = next_random(random_acq);
      a[0][47:0] = 48'h2_0000_0000 + 48'(acq_sent);
      acq <= acq_rec_t'(a);
      acq_valid <= 1'b1;
      acq_sent++;
    end else begin
      acq_valid <= 1'b0;
      acq <= 'x;
    end
  end

  prompt_rec_t prompt_last;
  bit          prompt_waiting;

  always @(posedge clk) begin
    if (rst_n && prompt_waiting && prompt_valid) check(prompt == prompt_last, "prompt held");
    prompt_waiting = rst_n && prompt_valid && !prompt_ready;
    prompt_last = prompt;
  end

  task automatic configure(input int r, input logic [39:0] base, input logic [31:0] size);
    cfg_base[r] = base;
    cfg_size[r] = size;
    reg_write(r, 0, base[31:0]);
    reg_write(r, 1, 32'(base[39:32]));
    reg_write(r, 2, size);
    sw_rd[r] = 0;
    sw_wr_seen[r] = 0;
    model_rd[r] = 0;
    model_resv[r] = 0;
  endtask

  task automatic run(input int cycles, input int service_rate = 30, input bit [2:0] serviced = 3'b111);
    for (int i = 0; i < cycles; i += 8) begin
      repeat (8) @(negedge clk);
      for (int r = 0; r < Rings; r++) begin
        if (serviced[r] && pick(random_software, 0, 99) < service_rate) begin
          consume(r, pick(random_software, 1, 4));
        end
      end
    end
  endtask

  // drain everything, then compare counts
  task automatic settle_and_account(input string what);
    logic [31:0] value;
    bit busy;
    for (int r = 0; r < Rings; r++) sources_on[r] = 1'b0;
    epochs_on = 1'b0;
    repeat (20) @(negedge clk);
    for (int n = 0; n < 400; n++) begin
      busy = meas_hold || outstanding != 0 || awvalid || wvalid || prompt_valid || acq_valid;
      for (int r = 0; r < Rings; r++) begin
        reg_read(r, 6, value);
        busy |= value[4];
        consume(r);
      end
      if (!busy) break;
      repeat (50) @(negedge clk);
    end
    for (int r = 0; r < Rings; r++) begin
      int unsigned dropped;
      consume(r);
      dropped = model_drops[r] + maybe_lost[r];
      foreach (expect_q[r][i]) begin
        if (expect_q[r][i].maybe) dropped++;
        else check(1'b0, $sformatf("%s: ring %0d record %012h never written", what, r,
                                   expect_q[r][i].id));
      end
      expect_q[r].delete();
      maybe_lost[r] = 0;
      model_drops[r] = dropped;
      expect_reg(r, 7, dropped, $sformatf("%s: drops", what));
      check(offered[r] == consumed[r] + dropped, $sformatf(
            "%s: ring %0d offered %0d, written %0d, dropped %0d", what, r, offered[r], consumed[r],
            dropped));
      $display("%s: ring %0d offered %0d written %0d dropped %0d", what, r, offered[r],
               consumed[r], dropped);
    end
    check(meas_written_pulses == consumed[0], $sformatf("%s: %0d measurement written pulses",
                                                        what, meas_written_pulses));
    check(prompt_written_pulses == consumed[1], $sformatf("%s: %0d prompt written pulses", what,
                                                          prompt_written_pulses));
    reg_access(1'b0, 20'h040C0, '0, '0, value, busy);
    check(!busy && value == model_skips, $sformatf("%s: MEAS_SKIPS %0d, expected %0d", what, value,
                                                   model_skips));
  endtask

  // One prompt record offered in the current cycle, which must be a cycle in which the ring
  // takes it.
  task automatic offer_prompt_now();
    prompt_rec_t p;
    for (int k = 0; k < SmallWords; k++) p[64*k+:64] = next_random(random_prompt);
    p.index = 48'h1_0000_0000 + 48'(prompt_sent);
    p.rtype = RecPrompt;
    prompt = p;
    prompt_valid = 1'b1;
    prompt_sent++;
    #0.1;
    check(prompt_ready, "prompt record taken in the cycle it is offered");
  endtask

  // An idle writer takes a prompt record in the cycle after its admission a, and the stop of a
  // failing response reaches the writer in the cycle after its handshake h (ring DMA chapter,
  // Error responses). The record is issued when a is before h and dropped without a burst when
  // a is h. gap is h - a.
  localparam int TakeAfterAdmission = 1;

  task automatic stop_edge_case(input int gap);
    logic [31:0] status;
    logic [31:0] wr;
    int unsigned bursts_before;
    int          waited;
    bit          issued;
    aw_rate = 100;
    w_rate = 100;
    manual_prompt = 1'b1;
    manual_b = 1'b1;
    @(negedge clk);
    bvalid = 1'b0;
    prompt_valid = 1'b0;

    // record A, whose burst fails and whose response is held
    inject_skip = 0;
    inject_ring = 1;
    inject_code = SlvErr;
    @(negedge clk);
    while (!prompt_ready) @(negedge clk);
    offer_prompt_now();
    @(negedge clk);
    prompt_valid = 1'b0;
    repeat (40) @(negedge clk);
    check(b_queue.size() == 1 && b_queue[0].ring == 1 && b_queue[0].resp == SlvErr &&
          !awvalid && !wvalid, "the failing burst waits for its response and the writer is idle");
    bursts_before = ring_bursts[1];

    // record B admitted in cycle a, the failing response taken in a + gap
    for (int k = 0; k <= gap; k++) begin
      if (k == 0) offer_prompt_now();
      if (k == gap) begin
        bvalid = 1'b1;
        bresp  = b_queue[0].resp;
        b_ring = b_queue[0].ring;
      end
      @(negedge clk);
      prompt_valid = 1'b0;
    end
    bvalid = 1'b0;
    bresp  = 'x;
    repeat (40) @(negedge clk);
    issued = TakeAfterAdmission <= gap;
    // a record can be cut in two bursts at a 4 KiB boundary or the ring end
    check((ring_bursts[1] != bursts_before) == issued, $sformatf(
          "a record admitted %0d cycles before the failing response's handshake gave %0d bursts, the rule issues %0s",
          gap, ring_bursts[1] - bursts_before, issued ? "it" : "none"));
    manual_b = 1'b0;
    manual_prompt = 1'b0;

    // restart where the ring stopped
    waited = 0;
    do begin
      repeat (20) @(negedge clk);
      reg_read(1, 6, status);
      waited++;
    end while (status[4] && waited < 500);
    check(status[0] && status[2:1] == SlvErr && !status[4], $sformatf(
          "ring 1 status %02h after the stop case", status[4:0]));
    reg_read(1, 3, wr);
    consume(1);
    reg_write(1, 5, 32'h3);
    waited = 0;
    do begin
      repeat (4) @(negedge clk);
      reg_read(1, 6, status);
      waited++;
    end while (status[0] && waited < 1000);
    check(status[4:0] == 5'd0, $sformatf("ring 1 restarted, status %02h", status[4:0]));
    model_stopped[1] = 1'b0;
    model_resv[1] = wr;
  endtask

  // stop one ring with an error response and restart it
  task automatic error_and_restart(input int r, input logic [1:0] code, input int skip_bursts);
    logic [31:0] status;
    logic [31:0] wr;
    logic [31:0] fail_off;
    int waited;
    err_seen[r] = 1'b0;
    inject_skip = skip_bursts;
    inject_ring = r;
    inject_code = code;
    waited = 0;
    while (!model_stopped[r] && waited < 200000) begin
      run(64);
      waited += 64;
    end
    check(model_stopped[r], $sformatf("ring %0d took an error response", r));
    // later records of the stopped ring are dropped; let some arrive
    run(2000);
    sources_on[r] = 1'b0;
    if (r == 0) epochs_on = 1'b0;
    repeat (30) @(negedge clk);
    waited = 0;
    do begin
      repeat (20) @(negedge clk);
      reg_read(r, 6, status);
      waited++;
    end while (status[4] && waited < 5000);
    check(status[0] && status[2:1] == code && !status[4], $sformatf(
          "ring %0d status %02h after error %0d", r, status[4:0], code));
    reg_read(r, 3, wr);
    fail_off = 32'(err_addr[r] - cfg_base[r]);
    check((fail_off - wr + cfg_size[r]) % cfg_size[r] < 32'(8 * rec_words[r]), $sformatf(
          "ring %0d WR %0d stays at the start of the failed record (burst at offset %0d)", r, wr,
          fail_off));
    consume(r);
    reg_write(r, 5, 32'h3);
    waited = 0;
    do begin
      repeat (4) @(negedge clk);
      reg_read(r, 6, status);
      waited++;
    end while (status[0] && waited < 1000);
    check(status[4:0] == 5'd0, $sformatf("ring %0d restarted, status %02h", r, status[4:0]));
    model_stopped[r] = 1'b0;
    model_resv[r] = wr;
    sources_on[r] = 1'b1;
    if (r == 0) epochs_on = 1'b1;
  endtask

  initial begin
    logic [31:0] value;
    logic        err;

    // the simulator's seed, drawn here before any other process runs, seeds every stream
    random_software = {$urandom, 32'h0};
    random_software |= 64'($urandom);
    random_fault    = mix(random_software ^ 64'd1);
    random_ready    = mix(random_software ^ 64'd2);
    random_lane     = mix(random_software ^ 64'd3);
    random_memory   = mix(random_software ^ 64'd4);
    random_prompt   = mix(random_software ^ 64'd5);
    random_acq      = mix(random_software ^ 64'd6);

    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    reg_req = '0;
    epochs_on = 1'b0;
    epoch_period = 48;
    fault_rate = 0;
    aw_rate = 100;
    w_rate = 100;
    b_delay_max = 4;
    inject_ring = -1;
    inject_code = Okay;
    inject_skip = 0;
    max_outstanding = 0;
    bursts_seen = 0;
    decision_check_on = 1'b1;
    decision_delays = '{default: 0};
    manual_prompt = 1'b0;
    manual_b = 1'b0;
    page_cuts = 0;
    end_cuts = 0;
    prompt_rate = 0;
    acq_rate = 0;
    prompt_sent = 0;
    acq_sent = 0;
    model_skips = 0;
    skip_log.delete();
    drop_timing_on = 1'b0;
    skips_edge_in = 0;
    skips_edge_out = 0;
    drops_edge_in = 0;
    drops_edge_out = 0;
    skips_since_written = 0;
    fault_acc = '0;
    meas_admitted = 0;
    hold_rise_due = 0;
    reg_note_valid = 1'b0;
    rec_words[0] = MeasWords;
    rec_words[1] = SmallWords;
    rec_words[2] = AcqWords;
    for (int r = 0; r < Rings; r++) begin
      expect_q[r].delete();
      model_enable[r] = 1'b0;
      model_stopped[r] = 1'b0;
      offered[r] = 0;
      model_drops[r] = 0;
      consumed[r] = 0;
      maybe_lost[r] = 0;
      cfg_size[r] = 0;
      cfg_base[r] = 0;
      sw_rd[r] = 0;
      sw_wr_seen[r] = 0;
      sources_on[r] = 1'b0;
      err_seen[r] = 1'b0;
      ring_bursts[r] = 0;
    end

    repeat (6) @(negedge clk);
    check(!awvalid && !wvalid && !meas_hold && !prompt_ready && !acq_ready && !reg_rsp.ready,
          "quiet in reset");

    // a register read in the first cycle after reset
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr = ring_reg(1, 2);
    rst_n = 1'b1;
    do @(posedge clk); while (!reg_rsp.ready);
    check(!reg_rsp.err && reg_rsp.rdata == 0, "SIZE read from the first cycle after reset");
    @(negedge clk);
    reg_req = '0;

    // reset values and illegal accesses
    for (int r = 0; r < Rings; r++) begin
      for (int i = 0; i < 8; i++) expect_reg(r, i, 32'h0, "reset value");
      reg_write(r, 3, 32'h8, 1'b1);
      reg_write(r, 6, 32'h1, 1'b1);
      reg_write(r, 7, 32'h1, 1'b1);
      reg_write(r, 2, 32'd56, 1'b1);
      reg_write(r, 2, 32'd64);
      expect_reg(r, 2, 32'd64, "minimum size");
      reg_write(r, 4, 32'd64, 1'b1);
      reg_write(r, 4, 32'd63);
      expect_reg(r, 4, 32'd56, "RD keeps 8-byte alignment");
      reg_write(r, 0, 32'hFFFF_FFFF);
      expect_reg(r, 0, 32'hFFFF_FFF8, "BASE_LO aligned");
      reg_write(r, 1, 32'hFFFF_FFFF);
      expect_reg(r, 1, 32'h0000_00FF, "BASE_HI holds 8 bits");
      reg_write(r, 0, 32'h1234_5678, 1'b0, 4'b0100);
      expect_reg(r, 0, 32'hFF34_FFF8, "BASE_LO byte strobe");
      reg_write(r, 5, 32'h1);
      reg_write(r, 0, 32'h0, 1'b1);
      reg_write(r, 2, 32'd128, 1'b1);
      expect_reg(r, 5, 32'h1, "CTRL enable");
      reg_write(r, 5, 32'h0);
      model_enable[r] = 1'b0;
    end
    for (int off = 'h20; off < 'h40; off += 4) begin
      reg_access(1'b0, 20'h04000 + 20'(off), '0, '0, value, err);
      check(err, "unused ring offset read");
    end
    reg_access(1'b0, 20'h040C4, '0, '0, value, err);
    check(err, "unused offset after MEAS_SKIPS");
    reg_access(1'b0, 20'h04100, '0, '0, value, err);
    check(err, "unused offset at 0x100");
    reg_access(1'b1, 20'h040C0, 32'h1, 4'hF, value, err);
    check(err, "MEAS_SKIPS is read-only");
    reg_access(1'b0, 20'h040C0, '0, '0, value, err);
    check(!err && value == 0, "MEAS_SKIPS reset value");

    // rings placed across 4 KiB pages, record sizes that do not divide the ring
    configure(0, 40'h12_3456_7F00, 32'(3 * 8 * MeasWords + 296));
    configure(1, 40'h00_0000_0FC8, 32'd1000);
    configure(2, 40'h80_0000_0FF0, 32'd216);
    for (int r = 0; r < Rings; r++) begin
      expect_reg(r, 2, cfg_size[r], "size");
      reg_write(r, 5, 32'h1);
      sources_on[r] = 1'b1;
    end

    // normal traffic
    prompt_rate = 40;
    acq_rate = 8;
    fault_rate = 2;
    epochs_on = 1'b1;
    run(30000);
    check(consumed[0] > 5 && consumed[1] > 100 && consumed[2] > 20, "records flowed on every ring");
    settle_and_account("normal traffic");

    // backpressure on every channel, slow software: full rings and skipped epochs
    aw_rate = 30;
    w_rate = 40;
    b_delay_max = 40;
    for (int r = 0; r < Rings; r++) sources_on[r] = 1'b1;
    epochs_on = 1'b1;
    epoch_period = 30;
    run(40000, 4);
    if (LargeBuild) check(model_skips > 0, "epochs skipped while the ring was slow");
    check(max_outstanding >= 4, $sformatf("%0d bursts outstanding", max_outstanding));
    settle_and_account("backpressure");

    // software stops reading: every ring fills and drops
    begin
      int unsigned drops_before[Rings];
      for (int r = 0; r < Rings; r++) drops_before[r] = model_drops[r];
      aw_rate = 90;
      w_rate = 90;
      b_delay_max = 8;
      epoch_period = 40;
      for (int r = 0; r < Rings; r++) sources_on[r] = 1'b1;
      epochs_on = 1'b1;
      run(20000, 0, 3'b000);
      run(2000);
      settle_and_account("full rings");
      for (int r = 0; r < Rings; r++) begin
        check(model_drops[r] > drops_before[r], $sformatf("ring %0d full and dropping", r));
      end
    end

    // back-to-back epochs against a stalled slave
    aw_rate = 2;
    w_rate = 3;
    epoch_period = 2;
    epochs_on = 1'b1;
    run(8000, 50);
    // MEAS_SKIPS read back to back, with a gap of one or two cycles so that the answers fall on
    // both parities of the epoch period
    for (int n = 0; n < 400; n++) begin
      reg_access(1'b0, 20'h040C0, '0, '0, value, err);
      check(!err, "MEAS_SKIPS read");
      if (n % 2 == 1) @(negedge clk);
    end
    check(skips_edge_in > 0 && skips_edge_out > 0, $sformatf(
          "MEAS_SKIPS read %0d times in the third cycle after a skip and %0d in the second",
          skips_edge_in, skips_edge_out));
    epochs_on = 1'b0;
    aw_rate = 100;
    w_rate = 100;
    settle_and_account("stalled slave");
    check(model_skips > 100, "back-to-back epochs skipped");

    // error responses: each ring stops alone and restarts where it stopped
    aw_rate = 80;
    w_rate = 80;
    b_delay_max = 10;
    epoch_period = 40;
    for (int r = 0; r < Rings; r++) sources_on[r] = 1'b1;
    epochs_on = 1'b1;
    // a restart changes ring 0's reservation unseen by the decision check, which stays off here
    decision_check_on = 1'b0;
    error_and_restart(1, SlvErr, 0);
    error_and_restart(0, DecErr, 7);
    error_and_restart(2, SlvErr, 1);
    error_and_restart(1, DecErr, 3);
    error_and_restart(0, SlvErr, 0);
    run(8000);
    settle_and_account("errors");

    // RD writes of ring 0 that reach it two cycles, one cycle and no cycle before an epoch
    // round's first cycle delay its decision by one, two and no cycles
    begin
      for (int r = 0; r < Rings; r++) sources_on[r] = 1'b0;
      epoch_period = 48;
      epochs_on = 1'b1;
      decision_check_on = 1'b1;
      for (int k = WriteReachesRing + ChangeHold; k >= WriteReachesRing; k--) begin
        repeat (2) begin
          do begin
            @(negedge clk);
            #0.1;
          end while (!(slot_count == 14 - k && (round_index + 1) % epoch_period_q == 0));
          rd_write_now(sw_rd[0]);
          repeat (700) @(negedge clk);
          consume(0);
        end
      end
      for (int delay = 0; delay <= ChangeHold; delay++) begin
        check(decision_delays[delay] != 0, $sformatf("no epoch decision delayed by %0d cycles",
                                                     delay));
      end
      $display("epoch decisions delayed by 0, 1, 2 cycles: %0d, %0d, %0d", decision_delays[0],
               decision_delays[1], decision_delays[2]);
      settle_and_account("decision timing");
    end

    // a record admitted in the cycle before a failing response is issued, one in its cycle not
    for (int gap = 0; gap <= 1; gap++) stop_edge_case(gap);
    settle_and_account("stop edge");

    // a disabled ring drops what arrives
    begin
      int unsigned written_before;
      int unsigned offered_before;
      written_before = consumed[0] + consumed[1] + consumed[2];
      offered_before = offered[0] + offered[1] + offered[2];
      for (int r = 0; r < Rings; r++) reg_write(r, 5, 32'h0);
      for (int r = 0; r < Rings; r++) begin
        drop_base[r] = model_drops[r];
        drop_log[r].delete();
      end
      drop_timing_on = 1'b1;
      for (int r = 0; r < Rings; r++) sources_on[r] = 1'b1;
      epochs_on = 1'b1;
      run(3000);

      // every record is dropped at its handshake; DROPS of each ring read back to back
      prompt_rate = 300;
      acq_rate = 150;
      for (int n = 0; n < 300; n++) begin
        reg_read(n % Rings, 7, value);
        if (n % 2 == 1) @(negedge clk);
      end
      prompt_rate = 40;
      acq_rate = 8;
      check(drops_edge_in > 0 && drops_edge_out > 0, $sformatf(
            "DROPS read %0d times in the fourth cycle after a drop and %0d in the third",
            drops_edge_in, drops_edge_out));
      settle_and_account("disabled");
      drop_timing_on = 1'b0;
      check(consumed[0] + consumed[1] + consumed[2] == written_before, "nothing written while disabled");
      check(offered[0] + offered[1] + offered[2] > offered_before + 10, "records offered while disabled");
    end

    check(page_cuts > 0, $sformatf("%0d bursts cut at a 4 KiB boundary", page_cuts));
    check(end_cuts > 0, $sformatf("%0d bursts cut at a ring end", end_cuts));

    // reset in the middle of traffic, then an access in the first cycle after it
    for (int r = 0; r < Rings; r++) reg_write(r, 5, 32'h1);
    for (int r = 0; r < Rings; r++) sources_on[r] = 1'b1;
    aw_rate = 50;
    w_rate = 50;
    epochs_on = 1'b1;
    repeat (1500) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    check(!awvalid && !wvalid && !meas_hold && !prompt_ready && !acq_ready, "reset stops the master");
    repeat (3) @(negedge clk);
    for (int r = 0; r < Rings; r++) begin
      sources_on[r] = 1'b0;
      expect_q[r].delete();
      offered[r] = 0;
      consumed[r] = 0;
      model_drops[r] = 0;
      maybe_lost[r] = 0;
      model_enable[r] = 1'b0;
      model_stopped[r] = 1'b0;
    end
    epochs_on = 1'b0;
    model_skips = 0;
    skip_log.delete();
    skips_since_written = 0;
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr = ring_reg(0, 2);
    rst_n = 1'b1;
    do @(posedge clk); while (!reg_rsp.ready);
    check(!reg_rsp.err && reg_rsp.rdata == 0, "SIZE is 0 again after reset");
    @(negedge clk);
    reg_req = '0;
    configure(0, 40'h00_0001_0000, 32'(2 * 8 * MeasWords + 64));
    configure(1, 40'h00_0002_0000, 32'd256);
    configure(2, 40'h00_0003_0000, 32'd64);
    for (int r = 0; r < Rings; r++) begin
      reg_write(r, 5, 32'h1);
      sources_on[r] = 1'b1;
    end
    epochs_on = 1'b1;
    run(6000);
    settle_and_account("after reset");

    $display("bursts %0d, most outstanding %0d, page cuts %0d, ring-end cuts %0d, skips %0d",
             bursts_seen, max_outstanding, page_cuts, end_cuts, model_skips);
    $display("counter reads at the boundary: MEAS_SKIPS %0d in, %0d out; DROPS %0d in, %0d out",
             skips_edge_in, skips_edge_out, drops_edge_in, drops_edge_out);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
