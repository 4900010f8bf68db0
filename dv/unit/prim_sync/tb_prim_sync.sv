module tb_prim_sync;

  localparam int unsigned Width = 6;
  localparam logic [Width-1:0] ResetValue = 6'h20;
  localparam int unsigned WatchdogCycles = 400_000;

  logic                src_clk = 1'b0;
  logic                dst_clk = 1'b0;
  logic                src_rst_n;
  logic                dst_rst_n;
  logic                src_valid;
  logic    [Width-1:0] src_data;
  logic                src_ready;
  logic                dst_valid;
  logic    [Width-1:0] dst_data;

  realtime             src_half = 0.873ns;
  realtime             dst_half = 12.22ns;

  csh_handshake_sync #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_dut (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid),
      .src_data_i (src_data),
      .src_ready_o(src_ready),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(dst_valid),
      .dst_data_o (dst_data)
  );

  always #(src_half) src_clk = ~src_clk;
  always #(dst_half) dst_clk = ~dst_clk;

  int unsigned             errors = 0;
  int unsigned             sent = 0;
  int unsigned             received = 0;
  int unsigned             lost = 0;
  int unsigned             gap_max = 4;
  logic        [Width-1:0] expected                   [$];
  logic        [Width-1:0] last_received = ResetValue;
  bit                      traffic = 1'b0;
  bit                      hold_driver = 1'b0;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // a register that starts at its reset value sees no reset edge, so the first reset is
  // checked only from its second cycle on
  bit checks_on = 1'b0;

  // No transfer may be accepted while either side is held in reset. A destination reset
  // reaches the source through its synchronizer, so the source may stay ready for two of its
  // own clock edges after it, and a word it accepts then is flushed.
  localparam int unsigned OpenEdges = 2;
  int unsigned src_edges_since_dst_reset = 100;

  always @(negedge dst_rst_n) src_edges_since_dst_reset = 0;

  // source driver: random gaps, data taken when valid and ready meet
  always @(posedge src_clk) begin
    if (src_edges_since_dst_reset < 100) src_edges_since_dst_reset++;
    if (checks_on && src_ready &&
        (!src_rst_n || (!dst_rst_n && src_edges_since_dst_reset > OpenEdges))) begin
      fail("ready high while a reset is asserted");
    end
    if (src_valid && src_ready) begin
      sent++;
      if (src_edges_since_dst_reset <= OpenEdges) begin
        lost++;
      end else begin
        expected.push_back(src_data);
      end
    end
    if (!hold_driver && !(src_valid && !src_ready)) begin
      src_valid <= traffic && ($urandom_range(gap_max, 0) == 0);
      src_data  <= Width'($urandom);
    end
  end

  // A word accepted before a source reset may still arrive within a few destination clocks
  // of that reset, or be lost; these wait for it until then.
  localparam int unsigned LateEdges = 4;
  logic        [Width-1:0] maybe_late[$];
  int unsigned             late_edges = 0;
  int unsigned             late_delivered = 0;

  // destination monitor
  always @(posedge dst_clk) begin
    if (maybe_late.size() != 0 && ++late_edges > LateEdges) begin
      lost += maybe_late.size();
      maybe_late.delete();
    end
    if (!dst_rst_n) begin
      last_received = ResetValue;
    end else if (dst_valid) begin
      received++;
      if (expected.size() == 0 && maybe_late.size() != 0) begin
        logic [Width-1:0] want;
        want = maybe_late.pop_front();
        late_delivered++;
        if (dst_data !== want) begin
          fail($sformatf("delivered 0x%0h after the source reset, sent 0x%0h", dst_data, want));
        end
      end else if (expected.size() == 0) begin
        fail($sformatf("word 0x%0h delivered with none in flight", dst_data));
      end else begin
        logic [Width-1:0] want;
        want = expected.pop_front();
        if (dst_data !== want) begin
          fail($sformatf("delivered 0x%0h, sent 0x%0h", dst_data, want));
        end
      end
      last_received = dst_data;
    end else if (dst_rst_n && dst_data !== last_received) begin
      fail($sformatf("output word changed to 0x%0h without a transfer", dst_data));
    end
  end



  // a destination reset drops the word in flight; after a source reset it may still arrive
  always @(negedge dst_rst_n) begin
    lost += expected.size() + maybe_late.size();
    expected.delete();
    maybe_late.delete();
  end

  always @(negedge src_rst_n) begin
    foreach (expected[k]) maybe_late.push_back(expected[k]);
    expected.delete();
    late_edges = 0;
  end

  // every output changes only at an edge of its own clock, or when its own side's reset
  // falls; a reset of the other side must not reach it asynchronously
  realtime     src_edge_time = -1;
  realtime     dst_edge_time = -1;

  always @(posedge src_clk) src_edge_time = $realtime;
  always @(posedge dst_clk) dst_edge_time = $realtime;

  always @(src_ready) begin
    if (checks_on && src_rst_n && $realtime != src_edge_time) begin
      fail("src_ready_o changed between source clock edges");
    end
  end

  always @(dst_valid or dst_data) begin
    if (checks_on && dst_rst_n && $realtime != dst_edge_time) begin
      fail("a destination output changed between destination clock edges");
    end
  end

  // Chained reset synchronizers under a reset that is low from time zero, so no flop in them
  // sees a falling edge. Each output must be low before the first clock edge, whatever state
  // the flops start in, must stay low while its input is low, and must rise on exactly the
  // second edge of its own clock after its input rises. The release waits for two edges of
  // both clocks, because a flop that has seen neither a reset edge nor a clock edge keeps its
  // start state in simulation.
  localparam int unsigned Chains = 16;
  logic              chain_rst_n = 1'b0;
  logic [Chains-1:0] chain_first;
  logic [Chains-1:0] chain_second;
  bit                chain_done = 1'b0;

  for (genvar c = 0; c < Chains; c++) begin : g_chain
    csh_rst_sync u_first (
        .clk_i (src_clk),
        .rst_ni(chain_rst_n),
        .rst_no(chain_first[c])
    );

    csh_rst_sync u_second (
        .clk_i (dst_clk),
        .rst_ni(chain_first[c]),
        .rst_no(chain_second[c])
    );
  end

  task automatic check_chain(string where, logic [Chains-1:0] first, logic [Chains-1:0] second);
    if (chain_first !== first || chain_second !== second) begin
      fail($sformatf("chained resets %s: first %h second %h, expected %h and %h", where,
                     chain_first, chain_second, first, second));
    end
  endtask

  initial begin
    #0.05ns;
    check_chain("before any clock edge", '0, '0);
    repeat (2) begin
      @(posedge dst_clk);
      #0.01ns;
      check_chain("while the input is low", '0, '0);
    end

    // release between source edges, count source edges, then destination edges
    @(negedge src_clk);
    chain_rst_n = 1'b1;
    @(posedge src_clk);
    #0.01ns;
    check_chain("one source edge after release", '0, '0);
    @(posedge src_clk);
    #0.01ns;
    check_chain("two source edges after release", '1, '0);
    @(posedge dst_clk);
    #0.01ns;
    check_chain("one destination edge after the first level rose", '1, '0);
    @(posedge dst_clk);
    #0.01ns;
    check_chain("two destination edges after the first level rose", '1, '1);

    // a reset asserted between clock edges reaches both levels at once
    @(negedge dst_clk);
    #0.1ns;
    chain_rst_n = 1'b0;
    #0.01ns;
    check_chain("right after the input fell", '0, '0);
    chain_done = 1'b1;
  end

  int unsigned cycles = 0;
  always @(posedge src_clk) begin
    cycles++;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: %0d source cycles", cycles);
  end

  task automatic run_phase(realtime src_h, realtime dst_h, int unsigned words, int unsigned gaps);
    int unsigned target;
    src_half = src_h;
    dst_half = dst_h;
    gap_max  = gaps;
    target   = sent + words;
    traffic  = 1'b1;
    while (sent < target) @(posedge src_clk);
    traffic = 1'b0;
    repeat (12) @(posedge dst_clk);
    repeat (8) @(posedge src_clk);
    if (expected.size() != 0) fail($sformatf("%0d words not delivered", expected.size()));
    $display("phase src %0t dst %0t: %0d sent, %0d received", src_h * 2, dst_h * 2, sent, received);
  endtask

  // one side is reset while words are moving, then the first cycle with ready high sends
  task automatic reset_one_side(bit source_side);
    traffic = 1'b1;
    gap_max = 0;
    repeat ($urandom_range(40, 5)) @(posedge src_clk);
    if (source_side) begin
      #(src_half / 3) src_rst_n = 1'b0;
      repeat (3) @(posedge src_clk);
      #(src_half / 3) src_rst_n = 1'b1;
    end else begin
      #(dst_half / 3) dst_rst_n = 1'b0;
      repeat (3) @(posedge dst_clk);
      #(dst_half / 3) dst_rst_n = 1'b1;
    end
    traffic = 1'b0;
    if (!source_side) begin
      @(posedge dst_clk);
      if (dst_data !== ResetValue) fail("destination reset did not restore the reset value");
      last_received = ResetValue;
    end
    @(posedge src_clk iff src_ready);
    // first cycle with ready after the reset ends
    src_valid <= 1'b1;
    src_data  <= Width'($urandom);
    traffic = 1'b1;
    repeat (200) @(posedge src_clk);
    traffic = 1'b0;
    repeat (12) @(posedge dst_clk);
    repeat (8) @(posedge src_clk);
    if (expected.size() != 0)
      fail($sformatf("%0d words not delivered after reset", expected.size()));
  endtask

  // One word is accepted and the source is reset a given number of destination clocks later.
  // The destination either delivers that word whole or keeps its last word, and never shows
  // anything else while the source is in reset.
  int unsigned resets = 0;

  task automatic source_reset_in_flight(int unsigned dst_edges);
    int unsigned sent_before;
    logic [Width-1:0] old_word;
    traffic = 1'b0;
    repeat (12) @(posedge dst_clk);
    repeat (8) @(posedge src_clk);
    old_word = last_received;
    sent_before = sent;
    hold_driver = 1'b1;
    @(posedge src_clk iff src_ready);
    src_valid <= 1'b1;
    src_data  <= ~old_word;
    wait (sent > sent_before);
    @(negedge src_clk);
    src_valid <= 1'b0;
    repeat (dst_edges) @(posedge dst_clk);
    #(dst_half / 2) src_rst_n = 1'b0;
    resets++;
    repeat (3) @(posedge src_clk);
    #(src_half / 3) src_rst_n = 1'b1;
    repeat (LateEdges + 2) @(posedge dst_clk);
    if (dst_data !== old_word && dst_data !== ~old_word)
      fail($sformatf("output word %0h after a source reset, neither %0h nor %0h", dst_data, old_word,
                     ~old_word));
    $display("source reset %0d destination clocks after an accept: %s", dst_edges,
             dst_data === old_word ? "word lost, output kept" : "word delivered");
    hold_driver = 1'b0;
    @(posedge src_clk iff src_ready);
  endtask

  initial begin
    logic [Width-1:0] kept;
    // the resets start high and fall, so the design sees an edge from its random start state
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    src_valid = 1'b0;
    src_data  = '0;
    #0.1ns;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    repeat (2) @(posedge src_clk);
    checks_on = 1'b1;
    repeat (4) @(posedge dst_clk);
    if (dst_data !== ResetValue) fail("reset value missing");
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;

    // nominal core to band, the reverse, and random ratios
    run_phase(0.873ns, 12.22ns, 60, 0);
    run_phase(12.22ns, 0.873ns, 300, 3);
    for (int i = 0; i < 8; i++) begin
      run_phase(realtime'($urandom_range(4000, 300)) * 1ps, realtime'($urandom_range(4000, 300
                )) * 1ps, 150, $urandom_range(6, 0));
    end

    // the output word keeps its value across a source reset alone
    kept = last_received;
    src_half = 0.873ns;
    dst_half = 12.22ns;
    reset_one_side(1'b1);
    reset_one_side(1'b0);
    src_half = 6.1ns;
    dst_half = 1.3ns;
    reset_one_side(1'b1);
    reset_one_side(1'b0);
    if (kept === ResetValue) $display("note: last word before the resets equalled the reset value");

    // source resets timed against a word in flight, in both clock orders
    for (int k = 0; k < 6; k++) source_reset_in_flight(k);
    src_half = 0.873ns;
    dst_half = 12.22ns;
    for (int k = 0; k < 6; k++) source_reset_in_flight(k);
    if (late_delivered == 0) fail("no word in flight was delivered after a source reset");

    if (!chain_done) fail("chained reset checks did not finish");
    if (received < 1000) fail($sformatf("only %0d words received", received));
    if (sent != received + lost)
      fail($sformatf("%0d sent, %0d received, %0d lost in resets", sent, received, lost));
    if (lost > 4 + resets) fail($sformatf("%0d words lost in %0d resets", lost, 4 + resets));
    $display("%0d sent, %0d received (%0d after a source reset), %0d lost in resets", sent,
             received, late_delivered, lost);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
