`timescale 1ns / 1ps

module tb_loop_engine_mutants;

  import csh_pkg::*;
  import csh_loop_pkg::*;

  localparam int unsigned Depth = 16;
  localparam int unsigned Cases = 2000;
  localparam longint unsigned WatchdogCycles = 200_000;
  localparam longint unsigned LateMargin = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #0.873 clk = ~clk;

  // design under test
  index_t                      round_index = '0;
  logic                        push = 1'b0;
  loop_upd_t                   entry = '0;
  logic                        upd_valid;
  update_t                     upd;
  logic                        upd_ready = 1'b0;
  logic        [$clog2(Depth):0] count;
  logic                        ev_update;
  logic                        ev_late;
  logic                        ev_jump;
  logic signed [         15:0] ev_slack;

  csh_loop_out #(
    .Depth (Depth)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .round_index_i (round_index),
    .push_i        (push),
    .entry_i       (entry),
    .upd_valid_o   (upd_valid),
    .upd_o         (upd),
    .upd_ready_i   (upd_ready),
    .count_o       (count),
    .ev_update_o   (ev_update),
    .ev_late_o     (ev_late),
    .ev_jump_o     (ev_jump),
    .ev_slack_o    (ev_slack)
  );

  // checks
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // round index near a carry out of bit 23, with the bits above it set or clear, or near the wrap
  function automatic index_t random_apply(int unsigned kind);
    index_t value;
    value = {$urandom(), $urandom()};
    case (kind)
      0: value[23:0] = 24'(LateMargin + $urandom_range(40));
      1: value[23:0] = 24'hff_ffff - 24'($urandom_range(40));
      2: value[25:24] = 2'($urandom_range(1, 3));
      3: value = index_t'(LateMargin) + index_t'($urandom_range(80)) - index_t'(40);
      default: ;
    endcase
    return value;
  endfunction

  // one update through the queue, taken with the round index at late_index + offset
  task automatic one_case(index_t apply_index, longint offset);
    loop_upd_t e;
    index_t late_index;
    index_t taken_at;
    bit expect_late;
    late_index = apply_index - index_t'(LateMargin);
    taken_at = late_index + index_t'(offset);
    // late when the round index is after the bound, modulo 2^48
    expect_late = signed'(taken_at - late_index) > 0;

    e = '0;
    e.chan = chan_t'($urandom);
    e.gen = gen_t'($urandom);
    e.apply_index = apply_index;
    e.late_index = late_index;
    e.carr_vld = 1'($urandom);
    e.carr_freq = $urandom();
    e.code_vld = 1'($urandom);
    e.code_freq = $urandom();

    @(negedge clk);
    push = 1'b1;
    entry = e;
    @(negedge clk);
    push = 1'b0;
    round_index = taken_at;
    check(upd_valid, "update offered after the push");
    check(upd.chan == e.chan && upd.gen == e.gen && upd.apply_index == e.apply_index,
          $sformatf("update fields for apply %h", apply_index));
    if (expect_late) $assertoff(0, tb_loop_engine_mutants.dut.UpdateLate);
    upd_ready = 1'b1;
    @(negedge clk);
    upd_ready = 1'b0;
    check(ev_update, "update event after the take");
    check(ev_late == expect_late, $sformatf(
          "apply %h taken at round %h: late %0d, expected %0d", apply_index, taken_at, ev_late,
          expect_late));
    check(!upd_valid && count == 0, "queue empty after the take");
    @(negedge clk);
    if (expect_late) $asserton(0, tb_loop_engine_mutants.dut.UpdateLate);
    check(!ev_late, "late event lasts one cycle");
  endtask

  initial begin
    int unsigned late_cases;
    late_cases = 0;
    #0.2 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    check(!upd_valid, "queue empty after reset");

    // on time and late around the split of the 48-bit compare
    for (int n = 0; n < Cases; n++) begin
      index_t apply_index;
      longint offset;
      apply_index = random_apply(n % 5);
      offset = longint'($urandom_range(80)) - 40;
      if (offset > 0) late_cases++;
      one_case(apply_index, offset);
    end

    // exactly at the deadline and one round past it, with the high half equal
    one_case(48'h0001_0300_0010, 0);
    one_case(48'h0001_0300_0010, 1);
    one_case(48'h7fff_ff00_0000, 0);
    one_case(48'h7fff_ff00_0000, -1);
    one_case(48'h0000_0100_0020, 0);

    $display("%0d updates taken, %0d of them late", Cases + 5, late_cases + 1);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
