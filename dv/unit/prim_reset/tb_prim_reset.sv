module tb_prim_reset;

  localparam int unsigned Copies = 16;
  localparam int unsigned Width = 16;
  localparam int unsigned Depth = 16;
  localparam int unsigned DropW = 4;
  localparam int unsigned PtrW = $clog2(Depth) + 1;
  localparam int unsigned AgcW = 6;
  localparam int unsigned Words = 24;
  localparam int unsigned WatchdogCycles = 20_000;

  // core and band clocks as in the top-level harness, the band clock starting later
  logic clk = 1'b0;
  logic band_clk = 1'b0;
  logic rst_n;
  logic band_rst_n;
  logic [Copies-1:0] core_rst_n;

  always #(0.873ns) clk = ~clk;

  initial begin
    #(3.1ns);
    forever begin
      band_clk = ~band_clk;
      #(12.22ns);
    end
  end

  logic [Copies-1:0]            wr_valid;
  logic [Copies-1:0][Width-1:0] wr_data;
  logic [Copies-1:0]            wr_full;
  logic [Copies-1:0]            wr_drop;
  logic [Copies-1:0]            wr_in_reset;
  logic [Copies-1:0]            rd_pop;
  logic [Copies-1:0][Width-1:0] rd_data;
  logic [Copies-1:0]            rd_gap;
  logic [Copies-1:0][DropW-1:0] rd_drop_count;
  logic [Copies-1:0]            rd_empty;
  logic [Copies-1:0][ PtrW-1:0] rd_level;
  logic [Copies-1:0]            rd_in_reset;
  logic [Copies-1:0]            src_valid;
  logic [Copies-1:0][ AgcW-1:0] src_data;
  logic [Copies-1:0]            src_ready;
  logic [Copies-1:0]            dst_valid;
  logic [Copies-1:0][ AgcW-1:0] dst_data;

  // sample fifo from the band, agc word to the band, each behind the core reset
  // Each copy has its own core reset synchronizer, as the block has one, so that its start
  // state differs between copies and some copy starts with it low and the wrapper's high.
  for (genvar c = 0; c < Copies; c++) begin : g_copy
    csh_rst_sync u_core_rst_sync (
        .clk_i (clk),
        .rst_ni(rst_n),
        .rst_no(core_rst_n[c])
    );

    csh_async_fifo #(
        .Width(Width),
        .Depth(Depth),
        .DropW(DropW)
    ) u_fifo (
        .wr_clk_i       (band_clk),
        .wr_rst_ni      (band_rst_n),
        .wr_valid_i     (wr_valid[c]),
        .wr_data_i      (wr_data[c]),
        .wr_full_o      (wr_full[c]),
        .wr_drop_o      (wr_drop[c]),
        .wr_in_reset_o  (wr_in_reset[c]),
        .rd_clk_i       (clk),
        .rd_rst_ni      (core_rst_n[c]),
        .rd_pop_i       (rd_pop[c]),
        .rd_data_o      (rd_data[c]),
        .rd_gap_o       (rd_gap[c]),
        .rd_drop_count_o(rd_drop_count[c]),
        .rd_empty_o     (rd_empty[c]),
        .rd_level_o     (rd_level[c]),
        .rd_in_reset_o  (rd_in_reset[c])
    );

    csh_handshake_sync #(
        .Width(AgcW)
    ) u_word (
        .src_clk_i  (clk),
        .src_rst_ni (core_rst_n[c]),
        .src_valid_i(src_valid[c]),
        .src_data_i (src_data[c]),
        .src_ready_o(src_ready[c]),
        .dst_clk_i  (band_clk),
        .dst_rst_ni (band_rst_n),
        .dst_valid_o(dst_valid[c]),
        .dst_data_o (dst_data[c])
    );
  end

  int unsigned errors = 0;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // Every output of a side in reset is checked at each of that side's clock edges, from the
  // first edge on. Before the first edge a flop whose reset had no falling edge still holds
  // its start state in simulation, which the assertions of the wrappers do not sample.
  int unsigned core_edges = 0;
  int unsigned band_edges = 0;

  always @(posedge clk) begin
    core_edges++;
    if (core_edges > WatchdogCycles) $fatal(1, "watchdog: %0d core cycles", core_edges);
    #(0.05ns);
    for (int c = 0; c < Copies; c++) begin
      if (core_rst_n[c] !== 1'b1 &&
          (rd_in_reset[c] !== 1'b1 || rd_empty[c] !== 1'b1 || rd_level[c] !== '0 ||
           src_ready[c] !== 1'b0)) begin
        fail($sformatf(
             "core edge %0d, copy %0d in reset: rd_in_reset %b rd_empty %b level %0d src_ready %b",
             core_edges,
             c,
             rd_in_reset[c],
             rd_empty[c],
             rd_level[c],
             src_ready[c]
             ));
      end
    end
  end

  always @(posedge band_clk) begin
    band_edges++;
    #(0.05ns);
    if (!band_rst_n) begin
      if (wr_in_reset !== '1 || wr_full !== '1 || dst_valid !== '0) begin
        fail($sformatf(
             "band edge %0d in reset: wr_in_reset %b wr_full %b dst_valid %b",
             band_edges,
             wr_in_reset,
             wr_full,
             dst_valid
             ));
      end
    end
  end

  // band side: a word per band edge once the fifo is out of reset
  logic        [Width-1:0] next_word      [Copies];
  logic        [Width-1:0] expect_word    [Copies];
  int unsigned             pushed         [Copies];
  int unsigned             popped         [Copies];
  bit                      traffic = 1'b0;

  always @(negedge band_clk) begin
    for (int c = 0; c < Copies; c++) begin
      wr_valid[c] <= traffic && !wr_in_reset[c] && !wr_full[c] && pushed[c] < Words;
      wr_data[c]  <= next_word[c];
    end
  end

  always @(posedge band_clk) begin
    for (int c = 0; c < Copies; c++) begin
      if (wr_valid[c] && !wr_full[c]) begin
        pushed[c]++;
        next_word[c] = next_word[c] + Width'(c + 1);
      end
    end
  end

  // core side: pop whatever is there and compare in order
  always @(negedge clk) begin
    for (int c = 0; c < Copies; c++) rd_pop[c] <= !rd_empty[c];
  end

  always @(posedge clk) begin
    for (int c = 0; c < Copies; c++) begin
      if (rd_pop[c] && !rd_empty[c]) begin
        if (rd_data[c] !== expect_word[c] || rd_gap[c]) begin
          fail($sformatf(
               "fifo %0d word %0d: got %h gap %b, expected %h",
               c,
               popped[c],
               rd_data[c],
               rd_gap[c],
               expect_word[c]
               ));
        end
        popped[c]++;
        expect_word[c] = expect_word[c] + Width'(c + 1);
      end
    end
  end

  // agc words: one per copy after release
  logic        [AgcW-1:0] sent_word [Copies];
  int unsigned            words_seen[Copies];

  always @(posedge band_clk) begin
    for (int c = 0; c < Copies; c++) begin
      if (band_rst_n && dst_valid[c]) begin
        words_seen[c]++;
        if (dst_data[c] !== sent_word[c]) begin
          fail($sformatf("handshake %0d delivered %h, sent %h", c, dst_data[c], sent_word[c]));
        end
      end
    end
  end

  initial begin
    // the resets start high and fall, as in the harness
    rst_n      = 1'b1;
    band_rst_n = 1'b1;
    wr_valid   = '0;
    wr_data    = '0;
    rd_pop     = '0;
    src_valid  = '0;
    src_data   = '0;
    for (int c = 0; c < Copies; c++) begin
      next_word[c]   = Width'(16'h1000 * c);
      expect_word[c] = next_word[c];
      pushed[c]      = 0;
      popped[c]      = 0;
      words_seen[c]  = 0;
      sent_word[c]   = AgcW'(c * 5 + 3);
    end
    #(0.1ns);
    rst_n      = 1'b0;
    band_rst_n = 1'b0;

    // core released first, band later, so both orders of the handshake start are crossed
    repeat (40) @(posedge clk);
    #(0.3ns) rst_n = 1'b1;
    repeat (3) @(posedge band_clk);
    #(2ns) band_rst_n = 1'b1;

    traffic = 1'b1;
    // An iff guard in a forked process sees the loop's last index under Verilator 5.052, so
    // each process polls its own ready bit instead
    for (int c = 0; c < Copies; c++) begin
      automatic int cc = c;
      fork
        begin
          do @(posedge clk); while (!src_ready[cc]);
          #(0.2ns);
          src_valid[cc] = 1'b1;
          src_data[cc]  = sent_word[cc];
          @(posedge clk);
          #(0.2ns);
          src_valid[cc] = 1'b0;
        end
      join_none
    end

    wait (core_edges > 3_000);
    for (int c = 0; c < Copies; c++) begin
      if (pushed[c] != Words || popped[c] != Words) begin
        fail($sformatf(
             "fifo %0d: %0d words pushed, %0d popped, expected %0d", c, pushed[c], popped[c], Words
             ));
      end
      if (words_seen[c] != 1) begin
        fail($sformatf("handshake %0d delivered %0d words, expected 1", c, words_seen[c]));
      end
    end
    $display("%0d copies: %0d words through each fifo, one word through each handshake", Copies,
             Words);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
