`timescale 1ns / 1ps

module tb_chan_handoff;
  import csh_pkg::*;

  localparam int unsigned NumLanes = 2;
  localparam int unsigned NumChannels = NumLanes * SLOTS;
  localparam int unsigned Watchdog = 64_000_000;
  localparam int unsigned RowWords = 19;
  localparam int unsigned RowW = $bits(chan_cfg_t);
  localparam logic [19:0] Commit = 20'h08000;
  localparam logic [19:0] ShadowBase = 20'h10000;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b1;
  round_t                                 round;
  reg_req_t                               req;
  reg_rsp_t                               rsp;
  logic         [NumLanes-1:0]            commit_valid;
  commit_req_t                            commit;
  logic         [NumLanes-1:0]            commit_ready;
  slot_status_t [NumLanes-1:0][SLOTS-1:0] slot_status;
  lane_event_t  [NumLanes-1:0]            lane_event;
  logic                                   upd_valid;
  update_t                                upd;
  logic                                   upd_ready;
  logic                                   irq_commit_error;
  logic                                   irq_loop_late;
  logic                                   irq_dump_overflow;
  logic                                   ho_valid;
  handoff_req_t                           ho;
  logic                                   ho_ready;
  handoff_status_e                        ho_status;

  always #1 clk = ~clk;

  // a falling edge, so the asynchronous reset fires from the random start state
  initial #0.5 rst_n = 1'b0;

  csh_chan_mgr #(
      .NumLanes(NumLanes)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .round_i            (round),
      .reg_req_i          (req),
      .reg_rsp_o          (rsp),
      .commit_valid_o     (commit_valid),
      .commit_o           (commit),
      .commit_ready_i     (commit_ready),
      .slot_status_i      (slot_status),
      .lane_event_i       (lane_event),
      .upd_valid_o        (upd_valid),
      .upd_o              (upd),
      .upd_ready_i        (upd_ready),
      .irq_commit_error_o (irq_commit_error),
      .irq_loop_late_o    (irq_loop_late),
      .irq_dump_overflow_o(irq_dump_overflow),
      .handoff_valid_i    (ho_valid),
      .handoff_i          (ho),
      .handoff_ready_o    (ho_ready),
      .handoff_status_o   (ho_status)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;
  longint      cycle = 0;

  // handoffs behind a disable now, on a real lane, run alongside the checks below
  bit          disable_done;
  int unsigned disable_passed;
  int unsigned disable_failed;

  handoff_disable u_disable (
      .clk   (clk),
      .done  (disable_done),
      .passed(disable_passed),
      .failed(disable_failed)
  );

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "cycle watchdog");
  end

  // fake lanes: take a commit after a random wait and record it
  commit_req_t commits[$];
  int          commit_lane[$];
  longint      commit_cycle[$];
  int          lane_wait = 0;

  initial begin
    commit_ready = '0;
    forever begin
      @(negedge clk);
      commit_ready = '0;
      if (rst_n && commit_valid != '0) begin
        if (lane_wait > 0) begin
          lane_wait--;
        end else begin
          commit_ready = commit_valid;
          commits.push_back(commit);
          commit_cycle.push_back(cycle);
          for (int l = 0; l < NumLanes; l++) if (commit_valid[l]) commit_lane.push_back(l);
          lane_wait = $urandom_range(0, 12);
        end
      end
    end
  end

  initial begin
    round      = '0;
    lane_event = '0;
    upd_ready  = 1'b1;
    slot_status = '0;
  end

  // register access held until answered
  longint answer_cycle;

  task automatic reg_access(input bit write, input logic [19:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    @(negedge clk);
    req.valid = 1'b1;
    req.write = write;
    req.addr  = addr;
    req.wdata = data;
    req.wstrb = write ? 4'hF : 4'h0;
    do @(posedge clk); while (!rsp.ready);
    answer_cycle = cycle;
    rdata = rsp.rdata;
    err   = rsp.err;
    @(negedge clk);
    req = '0;
  endtask

  // handoff offered and held until answered
  handoff_status_e answer;
  longint          ho_answer_cycle;

  task automatic handoff(handoff_req_t value);
    @(negedge clk);
    ho_valid = 1'b1;
    ho       = value;
    do @(posedge clk); while (!ho_ready);
    ho_answer_cycle = cycle;
    answer = ho_status;
    @(negedge clk);
    ho_valid = 1'b0;
    ho       = '0;
  endtask

  // reference rows, written through the shadow window
  chan_cfg_t rows[NumChannels];

  task automatic write_row(int chan, chan_cfg_t row);
    logic [32*RowWords-1:0] padded;
    logic [31:0]            rdata;
    logic                   err;
    padded = (32 * RowWords)'(row);
    for (int w = 0; w < RowWords; w++) begin
      reg_access(1'b1, ShadowBase + 20'(256 * chan + 4 * w), padded[32*w+:32], rdata, err);
      check(!err, "shadow write");
    end
    rows[chan] = row;
  endtask

  task automatic check_row(int chan);
    logic [32*RowWords-1:0] padded;
    logic [31:0]            rdata;
    logic                   err;
    padded = (32 * RowWords)'(rows[chan]);
    for (int w = 0; w < RowWords; w++) begin
      reg_access(1'b0, ShadowBase + 20'(256 * chan + 4 * w), 32'h0, rdata, err);
      check(!err && rdata == padded[32*w+:32], $sformatf(
            "shadow row %0d word %0d reads 0x%08h after the handoff, expected 0x%08h", chan, w,
            rdata, padded[32*w+:32]));
    end
  endtask

  function automatic chan_cfg_t random_row();
    logic [32*RowWords-1:0] bits;
    chan_cfg_t              row;
    for (int w = 0; w < RowWords; w++) bits[32*w+:32] = $urandom;
    row = chan_cfg_t'(bits[RowW-1:0]);
    row.code.len_m1 = 14'd2045;
    row.start_chip  = 14'($urandom_range(0, 2045));
    row.code_freq[31] = 1'b0;
    return row;
  endfunction

  function automatic handoff_req_t random_handoff(int chan, int len);
    handoff_req_t value;
    value.chan        = chan_t'(chan);
    value.start_index = {$urandom, $urandom};
    value.start_chip  = 14'($urandom_range(0, len - 1));
    value.start_frac  = $urandom;
    value.carr_freq   = $urandom;
    value.code_freq   = {1'b0, 31'($urandom)};
    return value;
  endfunction

  // the row a handoff must send: the shadow row with the handoff's fields
  function automatic chan_cfg_t expected_row(int chan, handoff_req_t value);
    chan_cfg_t row;
    row             = rows[chan];
    row.start_index = value.start_index;
    row.start_chip  = value.start_chip;
    row.start_frac  = value.start_frac;
    row.carr_freq   = value.carr_freq;
    row.code_freq   = value.code_freq;
    row.load_freq   = 1'b1;
    row.disable_ch  = 1'b0;
    return row;
  endfunction

  task automatic expect_started(int chan, handoff_req_t value, string what);
    int sent_before;
    sent_before = commits.size();
    handoff(value);
    check(answer == HandoffStarted, $sformatf("%s: answered %s", what, answer.name()));
    check(commits.size() == sent_before + 1, $sformatf("%s: one commit sent", what));
    if (commits.size() == sent_before + 1) begin
      check(commit_lane[$] == chan / SLOTS && commits[$].slot == slot_t'(chan % SLOTS) &&
            commits[$].cmd == CmdCommit, $sformatf("%s: lane and slot", what));
      check(commits[$].cfg == expected_row(chan, value), $sformatf("%s: committed row", what));
      check(commit_cycle[$] == ho_answer_cycle, $sformatf(
            "%s: answered in the cycle the lane took it (%0d, %0d)", what, commit_cycle[$],
            ho_answer_cycle));
    end
  endtask

  task automatic expect_not_sent(handoff_req_t value, handoff_status_e status, string what);
    int sent_before;
    sent_before = commits.size();
    handoff(value);
    check(answer == status, $sformatf("%s: answered %s, expected %s", what, answer.name(),
                                      status.name()));
    check(commits.size() == sent_before, $sformatf("%s: nothing sent", what));
  endtask

  initial begin
    handoff_req_t value;
    logic [31:0]  rdata;
    logic         err;
    req      = '0;
    ho_valid = 1'b0;
    ho       = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // idle channels in both lanes, rows left as written
    for (int k = 0; k < 12; k++) begin
      int chan;
      // channel 20 stays unwritten for the case below
      chan = k == 0 ? 0 : k == 1 ? NumChannels - 1 : $urandom_range(0, 19);
      write_row(chan, random_row());
      value = random_handoff(chan, 2046);
      expect_started(chan, value, $sformatf("handoff %0d to idle channel %0d", k, chan));
      check_row(chan);
    end

    // busy in every other state and with a commit pending
    for (int s = 1; s < 4; s++) begin
      write_row(5, random_row());
      slot_status[0][5].state = chan_state_e'(s);
      expect_not_sent(random_handoff(5, 2046), HandoffBusy, $sformatf("channel in state %0d", s));
    end
    slot_status[0][5] = '0;
    slot_status[0][5].commit_pending = 1'b1;
    expect_not_sent(random_handoff(5, 2046), HandoffBusy, "commit pending");
    slot_status[0][5] = '0;

    // refused rows: start chip past the code, code rate of 2^31
    value = random_handoff(6, 2046);
    write_row(6, random_row());
    value.start_chip = 14'd2046;
    expect_not_sent(value, HandoffRefused, "start chip past the code");
    value = random_handoff(6, 2046);
    value.code_freq[31] = 1'b1;
    expect_not_sent(value, HandoffRefused, "code rate of 2^31");
    check_row(6);

    // a row never written reads as zero, so only chip 0 of a one-chip code at a slow rate passes
    value = random_handoff(20, 1);
    value.code_freq = 32'($urandom_range(0, 1 << 24));
    rows[20] = '0;
    expect_started(20, value, "row never written");

    // a host request waiting in the same cycle goes first
    write_row(7, random_row());
    fork
      reg_access(1'b1, Commit, 32'd7, rdata, err);
      handoff(random_handoff(7, 2046));
    join
    check(!err && answer_cycle < ho_answer_cycle, "host COMMIT served before the handoff");
    check(commits.size() >= 2 && commits[$-1].slot == slot_t'(7) && commits[$].slot == slot_t'(7),
          "both commits sent, COMMIT first");
    check(commits[$-1].cfg == rows[7], "the COMMIT sent the shadow row");

    // a host access that arrives during a handoff waits for it, then is served whole
    write_row(8, random_row());
    value = random_handoff(8, 2046);
    lane_wait = 12;
    fork
      handoff(value);
      begin
        repeat (2) @(negedge clk);
        reg_access(1'b0, ShadowBase + 20'(256 * 8), 32'h0, rdata, err);
      end
    join
    check(answer == HandoffStarted && commits[$].cfg == expected_row(8, value),
          "handoff served while a read waits");
    check(!err && rdata == rows[8][31:0], "the waiting read returns word 0 of the shadow row");
    check(answer_cycle > ho_answer_cycle && answer_cycle - ho_answer_cycle <= 5,
          $sformatf("the waiting read is answered after the handoff (%0d, %0d)", answer_cycle,
                    ho_answer_cycle));

    wait (disable_done);
    passed += disable_passed;
    failed += disable_failed;
    $display("chan_handoff: %0d checks passed, %0d failed", passed, failed);
    if (failed == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
