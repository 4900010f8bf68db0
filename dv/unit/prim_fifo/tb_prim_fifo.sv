module tb_prim_fifo;

  localparam int unsigned Width = 16;
  localparam int unsigned Depth = 16;
  localparam int unsigned DropW = 4;
  localparam int unsigned PtrW = $clog2(Depth) + 1;
  localparam int unsigned DropMax = 2 ** DropW - 1;
  localparam int unsigned WatchdogCycles = 2_000_000;

  typedef struct {
    logic [Width-1:0] data;
    bit               gap;
    int unsigned      count;
  } entry_t;

  logic                wr_clk = 1'b0;
  logic                rd_clk = 1'b0;
  logic                wr_rst_n;
  logic                rd_rst_n;
  logic                wr_valid;
  logic    [Width-1:0] wr_data;
  logic                wr_full;
  logic                wr_drop;
  logic                wr_in_reset;
  logic                rd_pop;
  logic    [Width-1:0] rd_data;
  logic                rd_gap;
  logic    [DropW-1:0] rd_drop_count;
  logic                rd_empty;
  logic    [ PtrW-1:0] rd_level;
  logic                rd_in_reset;

  realtime             wr_half = 12.22ns;
  realtime             rd_half = 0.873ns;

  always #(wr_half) wr_clk = ~wr_clk;
  always #(rd_half) rd_clk = ~rd_clk;

  csh_async_fifo #(
      .Width(Width),
      .Depth(Depth),
      .DropW(DropW)
  ) u_dut (
      .wr_clk_i       (wr_clk),
      .wr_rst_ni      (wr_rst_n),
      .wr_valid_i     (wr_valid),
      .wr_data_i      (wr_data),
      .wr_full_o      (wr_full),
      .wr_drop_o      (wr_drop),
      .wr_in_reset_o  (wr_in_reset),
      .rd_clk_i       (rd_clk),
      .rd_rst_ni      (rd_rst_n),
      .rd_pop_i       (rd_pop),
      .rd_data_o      (rd_data),
      .rd_gap_o       (rd_gap),
      .rd_drop_count_o(rd_drop_count),
      .rd_empty_o     (rd_empty),
      .rd_level_o     (rd_level),
      .rd_in_reset_o  (rd_in_reset)
  );

  // reference model and statistics
  entry_t      model              [$];
  bit          pending_gap = 1'b0;
  int unsigned pending_drops = 0;
  realtime     last_push = 0;
  realtime     last_pop = 0;
  realtime     rd_open = 0;
  int unsigned errors = 0;
  int unsigned pushes = 0;
  int unsigned pops = 0;
  int unsigned drops = 0;
  int unsigned gaps_seen = 0;
  int unsigned wr_cycles = 0;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // write driver: random gaps, held high, or an exact burst; controls change at negedges
  int unsigned wr_gap_max = 2;
  bit          wr_enable = 1'b0;
  bit          wr_force = 1'b0;
  int unsigned wr_burst = 0;

  always @(posedge wr_clk) begin
    wr_valid <= wr_force || wr_burst > 0 || (wr_enable && $urandom_range(wr_gap_max, 0) == 0);
    wr_data  <= Width'($urandom);
    if (wr_burst > 0) wr_burst--;
  end

  // read driver pops only what is shown, with random gaps or an exact burst
  int unsigned rd_gap_max = 2;
  bit          rd_enable = 1'b0;
  bit          rd_force = 1'b0;
  int unsigned rd_burst = 0;
  logic        pop_want = 1'b0;

  always @(posedge rd_clk) begin
    if (rd_burst > 0 && rd_pop) rd_burst--;
    pop_want <= rd_force || rd_burst > 0 || (rd_enable && $urandom_range(rd_gap_max, 0) == 0);
  end

  assign rd_pop = pop_want && !rd_empty;

  // a register that starts at its reset value sees no reset edge, so the first reset is
  // checked only from its second cycle on
  bit checks_on = 1'b0;

  // A reset reaches the other side through its synchronizer, so that side may go on for two
  // of its own clock edges; these count the edges since the other side's reset fell.
  localparam int unsigned OpenEdges = 2;
  int unsigned wr_edges_since_rd_reset = 100;
  int unsigned rd_edges_since_wr_reset = 100;

  always @(negedge rd_rst_n) wr_edges_since_rd_reset = 0;
  always @(negedge wr_rst_n) rd_edges_since_wr_reset = 0;
  always @(posedge wr_clk) if (wr_edges_since_rd_reset < 100) wr_edges_since_rd_reset++;
  always @(posedge rd_clk) if (rd_edges_since_wr_reset < 100) rd_edges_since_wr_reset++;

  // every output changes only at an edge of its own clock, or when its own side's reset
  // falls; a reset of the other side must not reach it asynchronously
  realtime     wr_edge_time = -1;
  realtime     rd_edge_time = -1;
  int unsigned async_changes = 0;

  always @(posedge wr_clk) wr_edge_time = $realtime;
  always @(posedge rd_clk) rd_edge_time = $realtime;

  always @(wr_full or wr_drop or wr_in_reset) begin
    if (checks_on && wr_rst_n && $realtime != wr_edge_time) begin
      async_changes++;
      fail($sformatf("write-side output changed between write clock edges (full %0b in reset %0b)",
                     wr_full, wr_in_reset));
    end
  end

  always @(rd_empty or rd_level or rd_in_reset) begin
    if (checks_on && rd_rst_n && $realtime != rd_edge_time) begin
      async_changes++;
      fail($sformatf("read-side output changed between read clock edges (empty %0b level %0d)",
                     rd_empty, rd_level));
    end
  end

  always @(rd_data or rd_gap or rd_drop_count) begin
    if (checks_on && rd_rst_n && !rd_empty && $realtime != rd_edge_time) begin
      async_changes++;
      fail("head entry changed between read clock edges while shown");
    end
  end

  // write monitor
  always @(posedge wr_clk) begin
    wr_cycles++;
    if (wr_cycles > WatchdogCycles) $fatal(1, "watchdog: %0d write cycles", wr_cycles);
    if (!checks_on) begin
    end else if (!wr_rst_n || (!rd_rst_n && wr_edges_since_rd_reset > OpenEdges)) begin
      if (!wr_full || !wr_in_reset || wr_drop) fail("write side open while a reset is asserted");
    end else if (!wr_in_reset && wr_valid) begin
      if (!wr_full) begin
        model.push_back('{data: wr_data, gap: pending_gap,
                        count: pending_drops > DropMax ? DropMax : pending_drops});
        pending_gap   = 1'b0;
        pending_drops = 0;
        pushes++;
        last_push = $realtime;
        if (wr_drop) fail("drop flagged on a stored write");
        if (model.size() > Depth)
          fail($sformatf("%0d entries stored in a %0d-deep FIFO", model.size(), Depth));
      end else begin
        if (!wr_drop) fail("write into a full FIFO without a drop pulse");
        pending_gap = 1'b1;
        pending_drops++;
        drops++;
      end
    end else if (wr_drop) begin
      fail("drop pulse without a write");
    end
    // full must clear once the write side has seen the last pop
    if (!wr_in_reset && !rd_in_reset && wr_full && model.size() < Depth &&
        $realtime - last_pop > 4 * 2 * wr_half + 2 * 2 * rd_half) begin
      fail($sformatf("full with %0d entries stored", model.size()));
    end
  end

  // read monitor
  always @(posedge rd_clk) begin
    if (rd_in_reset) rd_open = $realtime;
    if (!checks_on) begin
    end else if (!rd_rst_n || (!wr_rst_n && rd_edges_since_wr_reset > OpenEdges)) begin
      if (!rd_empty || !rd_in_reset || rd_level != 0)
        fail("read side shows data while a reset is asserted");
    end else if (!rd_in_reset) begin
      if (rd_level > model.size())
        fail($sformatf("level %0d with %0d stored", rd_level, model.size()));
      // the write pointer reaches the read side three cycles after the later of the last push
      // and the end of the read side's reset
      if ($realtime - last_push > 4 * 2 * rd_half + 2 * 2 * wr_half &&
          $realtime - rd_open > 4 * 2 * rd_half) begin
        if (rd_level != model.size())
          fail($sformatf("level %0d settled, %0d stored", rd_level, model.size()));
        if (rd_empty && model.size() != 0) fail($sformatf("empty with %0d stored", model.size()));
      end
      if (rd_pop) begin
        if (model.size() == 0) begin
          fail("pop with nothing stored");
        end else begin
          entry_t want;
          want = model.pop_front();
          if (rd_data !== want.data || rd_gap !== want.gap || rd_drop_count !== DropW'(want.count)) begin
            fail($sformatf(
                 "popped 0x%0h gap %0b count %0d, expected 0x%0h gap %0b count %0d",
                 rd_data,
                 rd_gap,
                 rd_drop_count,
                 want.data,
                 want.gap,
                 want.count
                 ));
          end
          if (rd_gap) gaps_seen++;
          pops++;
          last_pop = $realtime;
        end
      end
    end
  end

  // Either reset flushes the FIFO, each side when it reports itself in reset: the read side
  // may still pop what it showed until then, and what the write side stores until then is
  // lost once the read side has flushed.
  logic rd_in_reset_seen = 1'b1;
  logic wr_in_reset_seen = 1'b1;

  always @(posedge rd_clk) begin
    if (rd_in_reset && !rd_in_reset_seen) model.delete();
    rd_in_reset_seen = rd_in_reset;
  end

  always @(posedge wr_clk) begin
    if (wr_in_reset && !wr_in_reset_seen) begin
      if (rd_in_reset) model.delete();
      pending_gap   = 1'b0;
      pending_drops = 0;
    end
    wr_in_reset_seen = wr_in_reset;
  end

  task automatic set_clocks(realtime wr_h, realtime rd_h);
    wr_enable = 1'b0;
    rd_enable = 1'b1;
    wait (model.size() == 0);
    repeat (4) @(posedge wr_clk);
    wr_half = wr_h;
    rd_half = rd_h;
    repeat (4) @(posedge wr_clk);
    repeat (4) @(posedge rd_clk);
  endtask

  task automatic traffic(int unsigned writes, int unsigned wr_gap, int unsigned rd_gap);
    int unsigned target;
    target     = pushes + writes;
    wr_gap_max = wr_gap;
    rd_gap_max = rd_gap;
    wr_enable  = 1'b1;
    rd_enable  = 1'b1;
    while (pushes < target) @(posedge wr_clk);
    wr_enable = 1'b0;
    wait (model.size() == 0);
    $display("clocks %0t/%0t gaps %0d/%0d: %0d pushes, %0d pops, %0d drops", 2 * wr_half,
             2 * rd_half, wr_gap, rd_gap, pushes, pops, drops);
  endtask

  // fill, then exactly count writes while full, then one stored write that must carry them
  task automatic overflow(int unsigned count);
    int unsigned drops_before;
    @(negedge wr_clk);
    wr_enable = 1'b0;
    @(negedge rd_clk);
    rd_enable = 1'b0;
    wait (model.size() == 0);
    repeat (4) @(negedge rd_clk);
    repeat (4) @(negedge wr_clk);

    wr_burst = Depth;
    wait (wr_burst == 0);
    repeat (2) @(negedge wr_clk);
    if (model.size() != Depth || !wr_full)
      fail($sformatf("%0d writes did not fill the FIFO", Depth));

    drops_before = drops;
    wr_burst = count;
    wait (wr_burst == 0);
    repeat (2) @(negedge wr_clk);
    if (drops - drops_before != count)
      fail($sformatf("%0d drops counted for %0d", drops - drops_before, count));

    // one pop makes room for the write that carries the gap
    @(negedge rd_clk);
    rd_burst = 1;
    wait (rd_burst == 0);
    @(negedge wr_clk iff !wr_full);
    wr_burst = 1;
    wait (wr_burst == 0);
    repeat (2) @(negedge wr_clk);
    if (model.size() != Depth || model[$].gap !== 1'b1 ||
        model[$].count != (count > DropMax ? DropMax : count)) begin
      fail($sformatf("overflow of %0d stored gap %0b count %0d", count, model[$].gap, model[$].count
           ));
    end
    rd_gap_max = 0;
    rd_enable  = 1'b1;
    wait (model.size() == 0);
    $display("overflow of %0d samples: gap and count %0d checked", count,
             count > DropMax ? DropMax : count);
  endtask

  // a reset of one side in mid-traffic, then a write in the first cycle the write side is open
  task automatic reset_one_side(bit write_side);
    int unsigned pops_before;
    wr_gap_max = 1;
    rd_gap_max = 40;
    wr_enable  = 1'b1;
    rd_enable  = 1'b1;
    repeat ($urandom_range(60, 20)) @(posedge wr_clk);
    if (model.size() == 0) $display("note: reset with the FIFO empty");
    if (write_side) begin
      #(wr_half / 3) wr_rst_n = 1'b0;
      @(negedge wr_clk);
      wr_enable = 1'b0;
      wr_force  = 1'b1;
      repeat (3) @(posedge wr_clk);
      #(wr_half / 3) wr_rst_n = 1'b1;
    end else begin
      #(rd_half / 3) rd_rst_n = 1'b0;
      @(negedge wr_clk);
      wr_enable = 1'b0;
      wr_force  = 1'b1;
      repeat (3) @(posedge rd_clk);
      #(rd_half / 3) rd_rst_n = 1'b1;
    end
    // the other side closes through its synchronizer, and both stay closed until the flush is done
    wait (wr_in_reset && rd_in_reset);
    @(negedge rd_clk);
    rd_enable = 1'b0;
    rd_force = 1'b1;
    pops_before = pops;

    // the write held high through the reset lands in the first open cycle
    @(posedge wr_clk iff !wr_in_reset);
    if (wr_full || !wr_valid) fail("first write after the reset was not taken");
    @(negedge wr_clk);
    wr_force = 1'b0;
    // the model was flushed by the reset, so the first pop must return that write
    wait (pops > pops_before);
    @(negedge rd_clk);
    rd_force   = 1'b0;
    rd_gap_max = 0;
    rd_enable  = 1'b1;
    wait (model.size() == 0);
    $display("reset of the %s side alone checked", write_side ? "write" : "read");
  endtask

  int unsigned drop_lengths[5] = '{1, 15, 16, 17, 32};

  initial begin
    wr_valid = 1'b0;
    wr_data  = '0;
    // the resets start high and fall, so the design sees an edge from its random start state
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    #0.1ns;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    repeat (2) @(posedge rd_clk);
    repeat (2) @(posedge wr_clk);
    checks_on = 1'b1;
    repeat (3) @(posedge wr_clk);
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    repeat (4) @(posedge wr_clk);

    // nominal band write side and core read side, then the reverse
    set_clocks(12.22ns, 0.873ns);
    traffic(400, 0, 20);
    traffic(400, 2, 40);
    set_clocks(0.873ns, 12.22ns);
    traffic(400, 3, 0);
    traffic(400, 20, 1);

    // random ratios and gaps
    for (int i = 0; i < 10; i++) begin
      set_clocks(realtime'($urandom_range(15000, 500)) * 1ps, realtime'($urandom_range(15000, 500
                 )) * 1ps);
      traffic(300, $urandom_range(4, 0), $urandom_range(4, 0));
    end

    // drops of several lengths at the nominal clocks
    set_clocks(12.22ns, 0.873ns);
    foreach (drop_lengths[i]) overflow(drop_lengths[i]);
    set_clocks(0.873ns, 12.22ns);
    overflow(16);

    // each reset alone, in both clock orders
    set_clocks(12.22ns, 0.873ns);
    reset_one_side(1'b1);
    reset_one_side(1'b0);
    set_clocks(0.873ns, 12.22ns);
    reset_one_side(1'b1);
    reset_one_side(1'b0);
    set_clocks(3.1ns, 2.3ns);
    reset_one_side(1'b1);
    reset_one_side(1'b0);

    $display("%0d pushes, %0d pops, %0d drops, %0d gaps seen", pushes, pops, drops, gaps_seen);
    if (pushes < 4000 || drops < 100 || gaps_seen < 6) fail("too little traffic was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
