`timescale 1ns / 1ps

module tb_loop_recip;
  import csh_loop_pkg::*;
  import loop_model_pkg::*;

  localparam int unsigned Checks = 20000;
  localparam int unsigned Latency = RECIP_LAT;

  logic clk = 1'b0;
  logic [MAG_W-1:0] early;
  logic [MAG_W-1:0] late;
  logic signed [ERR_W-1:0] ratio;

  always #1 clk = ~clk;

  csh_recip dut (
      .clk_i  (clk),
      .early_i(early),
      .late_i (late),
      .ratio_o(ratio)
  );

  int unsigned passed;
  int unsigned failed;
  bit [63:0] bins_hit;

  // a pair whose normalized sum falls in seed bin k at exponent p
  task automatic pick_in_bin(int k, int p, output longint e, output longint l);
    longint s;
    longint span;
    span = (longint'(1) << p) / 64;
    if (span < 1) span = 1;
    s = (longint'(1) << p) + longint'(k) * span + longint'($urandom_range(0, 32'(span - 1)));
    if (s >= (longint'(1) << MAG_W)) s = (longint'(1) << MAG_W) - 1;
    e = longint'($urandom_range(0, 32'(s)));
    l = s - e;
  endtask

  function automatic int seed_bin(longint s);
    return int'((((s << (19 - (bit_length(s) - 1))) >> 4) >> 9) & 63);
  endfunction

  // one process drives, predicts and checks, so their order within an edge is fixed
  initial begin
    longint e;
    longint l;
    longint want[$];
    int unsigned edge_index;
    int unsigned due[$];
    passed = 0;
    failed = 0;
    bins_hit = '0;
    early = '0;
    late = '0;
    void'($urandom(11));
    edge_index = 0;
    while (passed + failed < Checks) begin
      @(negedge clk);
      edge_index++;
      if (edge_index > 4 * Checks) $fatal(1, "watchdog: no end after %0d cycles", edge_index);

      // result of operands driven Latency edges ago
      if (due.size() > 0 && due[0] == edge_index) begin
        longint expected;
        void'(due.pop_front());
        expected = want.pop_front();
        if (longint'(ratio) == expected) passed++;
        else begin
          failed++;
          if (failed < 10) $error("result %0d: got %0d, expected %0d", passed + failed, ratio,
                                  expected);
        end
      end

      // new operands: every seed bin at every exponent in turn, then random pairs
      if (edge_index <= Checks) begin
        if (edge_index % 2 == 0) begin
          pick_in_bin(int'((edge_index / 2) % 64), 7 + int'((edge_index / 128) % 12), e, l);
        end else begin
          // the engine's envelopes keep E + L below 2^MAG_W
          e = longint'($urandom_range(0, (1 << (MAG_W - 1)) - 1));
          l = longint'($urandom_range(0, (1 << (MAG_W - 1)) - 1));
        end
        early = MAG_W'(e);
        late = MAG_W'(l);
        want.push_back(code_ratio(e, l));
        due.push_back(edge_index + Latency);
        if (e + l != 0) bins_hit[seed_bin(e + l)] = 1'b1;
      end
    end
    if (bins_hit != '1) begin
      failed++;
      $error("seed bins not all exercised: %h", bins_hit);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed == Checks) $display("TEST PASSED");
    $finish;
  end
endmodule
