`timescale 1ns / 1ps

// one arbiter of a given size with four random sources and a scoreboard
module update_arb_env
  import csh_pkg::*;
#(
  parameter int unsigned NumLanes = 6,
  parameter int unsigned Seed = 1,
  parameter int unsigned Records = 4000
) (
  input  logic clk,
  output logic done,
  output int   passed,
  output int   failed
);

  localparam int unsigned NumChannels = NumLanes * SLOTS;
  localparam int unsigned Sources = 4;

  logic                    rst_n;
  logic    [Sources-1:0]   src_valid;
  update_t [Sources-1:0]   src;
  logic    [Sources-1:0]   src_ready;
  logic    [NumLanes-1:0]  lane_valid;
  update_t                 lane_upd;

  csh_update_arb #(
    .NumLanes (NumLanes)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .src_valid_i  (src_valid),
    .src_i        (src),
    .src_ready_o  (src_ready),
    .lane_valid_o (lane_valid),
    .lane_upd_o   (lane_upd)
  );

  update_t     expected[logic [47:0]];
  int unsigned sent;
  int unsigned received;
  int unsigned lost_in_reset;
  int unsigned dropped_offers;
  int unsigned next_seq[Sources];
  int unsigned wait_cycles[Sources];
  int unsigned max_wait;
  int unsigned valid_percent;
  logic        in_reset;
  logic        all_busy_phase;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("lanes=%0d: %s", NumLanes, what);
    end
  endtask

  function automatic update_t random_record(int unsigned source, int unsigned seq);
    update_t rec;
    rec = '0;
    for (int w = 0; w < $bits(update_t); w += 32) begin
      rec[w+:32] = $urandom();
    end
    rec.chan = chan_t'($urandom_range(NumChannels - 1));
    rec.apply_index = {2'(source), 14'(0), 32'(seq)};
    return rec;
  endfunction

  // sources: a record stays on the port until it is taken
  always @(negedge clk) begin
    if (in_reset) begin
      dropped_offers += $countones(src_valid);
      src_valid <= '0;
    end else begin
      for (int s = 0; s < Sources; s++) begin
        if (!src_valid[s] && next_seq[s] < Records / Sources) begin
          if (all_busy_phase || $urandom_range(99) < valid_percent) begin
            src[s]       <= random_record(s, next_seq[s]);
            src_valid[s] <= 1'b1;
            next_seq[s]++;
          end
        end
      end
    end
  end

  // acceptance and delivery
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < Sources; s++) begin
        if (src_valid[s] && src_ready[s]) begin
          check(!expected.exists(src[s].apply_index), "record id offered twice");
          expected[src[s].apply_index] = src[s];
          sent++;
          wait_cycles[s] = 0;
        end else if (src_valid[s]) begin
          wait_cycles[s]++;
          if (all_busy_phase && wait_cycles[s] > max_wait) begin
            max_wait = wait_cycles[s];
          end
        end
      end
      if (lane_valid != '0) begin
        int unsigned lane;
        check($onehot(lane_valid), "lane valid not one-hot");
        lane = 0;
        for (int l = 0; l < NumLanes; l++) begin
          if (lane_valid[l]) lane = l;
        end
        if (expected.exists(lane_upd.apply_index)) begin
          check(expected[lane_upd.apply_index] == lane_upd, "record changed on the way");
          check(lane == lane_upd.chan / SLOTS, $sformatf("channel %0d sent to lane %0d",
                                                         lane_upd.chan, lane));
          expected.delete(lane_upd.apply_index);
          received++;
        end else begin
          check(1'b0, "record delivered that was not sent, or delivered twice");
        end
      end
    end
  end

  // a source's ready is taken at the edge, so take its record off there too
  always @(posedge clk) begin
    for (int s = 0; s < Sources; s++) begin
      if (rst_n && src_valid[s] && src_ready[s]) begin
        src_valid[s] <= 1'b0;
      end
    end
  end

  initial begin
    done           = 1'b0;
    passed         = 0;
    failed         = 0;
    sent           = 0;
    received       = 0;
    lost_in_reset  = 0;
    dropped_offers = 0;
    max_wait       = 0;
    valid_percent  = 30;
    all_busy_phase = 1'b0;
    src_valid      = '0;
    in_reset       = 1'b1;
    src            = '0;
    rst_n          = 1'b0;
    for (int s = 0; s < Sources; s++) begin
      next_seq[s]    = 0;
      wait_cycles[s] = 0;
    end
    void'($urandom(Seed));
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;

    // light random traffic
    repeat (1500) @(posedge clk);

    // every source busy: round robin bounds every wait
    all_busy_phase = 1'b1;
    repeat (800) @(posedge clk);
    check(max_wait <= Sources - 1, $sformatf("a busy source waited %0d cycles", max_wait));
    all_busy_phase = 1'b0;

    // reset in mid traffic: the record in the output register is lost, nothing else
    valid_percent = 80;
    repeat (200) @(posedge clk);
    @(negedge clk);
    in_reset = 1'b1;
    rst_n    = 1'b0;
    #0.1;
    check(lane_valid == '0, "lane valid during reset");
    lost_in_reset = expected.size();
    expected.delete();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    check(lost_in_reset <= 1, $sformatf("%0d records in flight at reset", lost_in_reset));

    valid_percent = 60;
    wait (next_seq[0] >= Records / Sources && next_seq[1] >= Records / Sources &&
          next_seq[2] >= Records / Sources && next_seq[3] >= Records / Sources &&
          src_valid == '0);
    repeat (5) @(posedge clk);
    check(expected.size() == 0, $sformatf("%0d records never delivered", expected.size()));
    check(sent == received + lost_in_reset,
          $sformatf("sent %0d, received %0d, lost in reset %0d", sent, received, lost_in_reset));
    check(sent + dropped_offers == Records,
          $sformatf("sent %0d and withdrew %0d of %0d records", sent, dropped_offers, Records));
    $display("lanes=%0d: %0d records sent, %0d delivered, %0d in flight at reset, longest busy wait %0d",
             NumLanes, sent, received, lost_in_reset, max_wait);
    done = 1'b1;
  end

endmodule

module tb_update_arb;

  localparam int unsigned Watchdog = 100000;

  logic clk;
  logic done_large;
  logic done_small;
  int   passed_large;
  int   failed_large;
  int   passed_small;
  int   failed_small;
  int   cycle;

  initial clk = 1'b0;
  always #0.873 clk = ~clk;

  update_arb_env #(
    .NumLanes (6),
    .Seed     (11)
  ) u_large (
    .clk    (clk),
    .done   (done_large),
    .passed (passed_large),
    .failed (failed_large)
  );

  update_arb_env #(
    .NumLanes (2),
    .Seed     (23)
  ) u_small (
    .clk    (clk),
    .done   (done_small),
    .passed (passed_small),
    .failed (failed_small)
  );

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  initial begin
    cycle = 0;
    wait (done_large && done_small);
    $display("%0d passed, %0d failed", passed_large + passed_small, failed_large + failed_small);
    if (failed_large + failed_small == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
