`timescale 1ns / 1ps

module tb_corr_lane_mutants;

  import csh_pkg::*;
  import csh_corr_lane_pkg::*;

  localparam longint unsigned WatchdogCycles = 20_000;
  localparam int unsigned Rounds = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // design under test
  slot_t                    head_slot = '0;
  slot_ctl_t                head_ctl;
  logic        [BAND_W-1:0] head_active_band;
  logic        [CHIP_W-1:0] head_active_len_m1;
  lane_bank_t               head_standby;
  logic                     commit_valid = 1'b0;
  commit_req_t              commit = '0;
  logic                     commit_ready;
  logic                     codegen_wr_valid;
  codegen_wr_t              codegen_wr;
  logic                     wb_valid = 1'b0;
  slot_t                    wb_slot = '0;
  chan_state_e              wb_state = ChIdle;
  gen_t                     wb_gen = '0;
  logic                     wb_flip = 1'b0;
  logic                     wb_arm_clear = 1'b0;
  logic                     wb_dnow_clear = 1'b0;
  slot_status_t [SLOTS-1:0] slot_status;

  csh_lane_ctrl dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .head_slot_i          (head_slot),
    .head_ctl_o           (head_ctl),
    .head_active_band_o   (head_active_band),
    .head_active_len_m1_o (head_active_len_m1),
    .head_standby_o       (head_standby),
    .commit_valid_i       (commit_valid),
    .commit_i             (commit),
    .commit_ready_o       (commit_ready),
    .codegen_wr_valid_o   (codegen_wr_valid),
    .codegen_wr_o         (codegen_wr),
    .wb_valid_i           (wb_valid),
    .wb_slot_i            (wb_slot),
    .wb_state_i           (wb_state),
    .wb_gen_i             (wb_gen),
    .wb_flip_i            (wb_flip),
    .wb_arm_clear_i       (wb_arm_clear),
    .wb_dnow_clear_i      (wb_dnow_clear),
    .slot_status_o        (slot_status)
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

  // the head slot counts through the lane as in the pass pipeline, one slot a cycle
  always @(negedge clk) begin
    if (rst_n) head_slot <= head_slot == slot_t'(SLOTS - 1) ? '0 : head_slot + 1'b1;
  end

  // control state of every slot as the lane chapter gives it
  slot_ctl_t expected[SLOTS];

  function automatic int unsigned distance(int unsigned slot);
    return (int'(head_slot) + SLOTS - slot) % SLOTS;
  endfunction

  // inputs change just after a falling edge, once the head has moved on
  task automatic step();
    @(negedge clk);
    #0.1;
  endtask

  task automatic head_at(int unsigned slot);
    do step(); while (head_slot != slot_t'(slot));
  endtask

  // a disable-now command waits until the head is 12 slots past its own slot
  task automatic disable_now(int unsigned slot);
    head_at((slot + $urandom_range(LANE_WB)) % SLOTS);
    commit_valid = 1'b1;
    commit.slot = slot_t'(slot);
    commit.cmd = CmdDisableNow;
    commit.cfg = chan_cfg_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                              $urandom(), $urandom(), $urandom()});
    #0.2;
    while (distance(slot) <= LANE_WB) begin
      check(!commit_ready, $sformatf("slot %0d: no commit with the head %0d slots on", slot,
                                     distance(slot)));
      step();
    end
    check(commit_ready && distance(slot) == LANE_WB + 1,
          $sformatf("slot %0d: commit taken with the head %0d slots on", slot, distance(slot)));
    step();
    commit_valid = 1'b0;
    expected[slot].dnow = 1'b1;
  endtask

  task automatic head_read(int unsigned slot, string what);
    head_at(slot);
    check(head_ctl == expected[slot], $sformatf("slot %0d %s: head read %p, expected %p", slot, what,
                                                head_ctl, expected[slot]));
  endtask

  // a write-back in the cycle of a head read of the same slot shows only after the clock edge
  task automatic write_back(int unsigned slot, bit clear);
    chan_state_e state;
    gen_t gen;
    state = chan_state_e'($urandom_range(3));
    gen = gen_t'($urandom);
    head_at((slot + SLOTS - 1) % SLOTS);
    step();
    wb_valid = 1'b1;
    wb_slot = slot_t'(slot);
    wb_state = state;
    wb_gen = gen;
    wb_dnow_clear = clear;
    #0.2;
    check(head_slot == slot_t'(slot), "head on the written slot");
    check(head_ctl == expected[slot], $sformatf(
          "slot %0d: head read %p during its write-back, expected %p", slot, head_ctl, expected[slot]));
    check(slot_status[slot].state == expected[slot].state && slot_status[slot].gen == expected[slot].gen,
          $sformatf("slot %0d: status unchanged during its write-back", slot));
    step();
    wb_valid = 1'b0;
    wb_dnow_clear = 1'b0;
    expected[slot].state = state;
    expected[slot].gen = gen;
    if (clear) expected[slot].dnow = 1'b0;
    #0.2;
    check(slot_status[slot].state == state && slot_status[slot].gen == gen,
          $sformatf("slot %0d: status after the write-back", slot));
    head_read(slot, "after its write-back");
  endtask

  initial begin
    int unsigned order[SLOTS];
    #0.2 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    step();
    for (int s = 0; s < SLOTS; s++) begin
      expected[s] = '{state: ChIdle, gen: '0, arm: 1'b0, bank: 1'b0, dnow: 1'b0};
      check(slot_status[s].state == ChIdle && slot_status[s].gen == '0 && !slot_status[s].commit_pending,
            $sformatf("slot %0d idle after reset", s));
    end

    foreach (order[s]) order[s] = s;
    for (int r = 0; r < Rounds; r++) begin
      order.shuffle();
      foreach (order[i]) begin
        disable_now(order[i]);
        head_read(order[i], "after its disable-now command");
        if (r % 2 == 1) write_back(order[i], 1'b0);
        write_back(order[i], 1'b1);
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
