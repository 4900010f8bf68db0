`timescale 1ns / 1ps

module tb_mitigation;
  import csh_pkg::*;
  import csh_band_if_pkg::*;

  localparam longint Watchdog = 2_000_000;

  logic         clk;
  logic         rst_n;
  round_t       round;
  reg_req_t     req;
  reg_rsp_t     rsp;
  sample8_t     sample;
  logic [23:0]  requant;
  agc_sample_t  agc_sample;
  sample3_t     out;
  agc_cfg_t     agc_cfg;
  logic         agc_restart;
  logic         word_wr;
  logic [5:0]   word_wdata;
  logic [5:0]   word;
  logic         seed_valid;
  logic [15:0]  seed;
  logic         lockout;

  csh_mitigation dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .round_i      (round),
    .reg_req_i    (req),
    .reg_rsp_o    (rsp),
    .sample_i     (sample),
    .requant_i    (requant),
    .seed_valid_i (seed_valid),
    .seed_i       (seed),
    .agc_o        (agc_sample),
    .sample_o     (out)
  );

  csh_band_agc u_agc (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .slot_i        (round.slot),
    .sample_i      (agc_sample),
    .cfg_i         (agc_cfg),
    .restart_i     (agc_restart),
    .word_wr_i     (word_wr),
    .word_wdata_i  (word_wdata),
    .word_o        (word),
    .word_changed_o(),
    .acc_o         (),
    .seed_valid_o  (seed_valid),
    .seed_o        (seed),
    .lockout_o     (lockout)
  );

  int unsigned passed;
  int unsigned failed;
  int unsigned mismatches;
  longint      cycle;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $error("%s", what);
    end
  endtask

  initial clk = 1'b0;
  always #0.873 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // rounds as the time base drives them, restarting at round 0 after a reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round.index      <= '0;
      round.slot       <= '0;
      round.start      <= 1'b1;
      round.meas_epoch <= 1'b0;
    end else begin
      round.slot  <= round.slot == 13 ? '0 : round.slot + 1;
      round.start <= round.slot == 13;
      if (round.slot == 13) round.index <= round.index + 1;
    end
  end

  // files from the generator
  typedef struct {
    logic [7:0] out;
    logic [5:0] word;
    bit         lockout;
    bit         skip_word;
  } expect_t;

  typedef struct {
    string       kind;
    logic [19:0] addr;
    logic [31:0] data;
    bit          err;
    int          args[5];
  } op_t;

  sample8_t stimulus[$];
  expect_t  expected[$];
  op_t      ops[int];

  task automatic load_files();
    int fd;
    int code;
    int valid;
    int i_value;
    int q_value;
    int line;
    expect_t e;
    fd = $fopen("stimulus.txt", "r");
    if (fd == 0) $fatal(1, "stimulus.txt missing");
    while ($fscanf(fd, "%d %h %h", valid, i_value, q_value) == 3) begin
      stimulus.push_back('{valid: 1'(valid), iq: '{i: 8'(i_value), q: 8'(q_value)}});
    end
    $fclose(fd);
    fd = $fopen("expected.txt", "r");
    if (fd == 0) $fatal(1, "expected.txt missing");
    while (1) begin
      int o;
      int w;
      int l;
      int s;
      code = $fscanf(fd, "%h %h %d %d", o, w, l, s);
      if (code != 4) break;
      e.out = 8'(o);
      e.word = 6'(w);
      e.lockout = 1'(l);
      e.skip_word = 1'(s);
      expected.push_back(e);
    end
    $fclose(fd);
    fd = $fopen("ops.txt", "r");
    if (fd == 0) $fatal(1, "ops.txt missing");
    while ($fscanf(fd, "%d", line) == 1) begin
      op_t o;
      string kind;
      code = $fscanf(fd, "%s", kind);
      o.kind = kind;
      if (kind == "w" || kind == "r") begin
        int a;
        int d;
        int er;
        code = $fscanf(fd, "%h %h %d", a, d, er);
        o.addr = 20'(a);
        o.data = 32'(d);
        o.err = 1'(er);
      end else if (kind == "ws" || kind == "rs") begin
        int a;
        int d;
        int er;
        code = $fscanf(fd, "%h %h %d %d", a, d, er, o.args[0]);
        o.addr = 20'(a);
        o.data = 32'(d);
        o.err = 1'(er);
      end else if (kind == "requant") begin
        code = $fscanf(fd, "%d %d %d", o.args[0], o.args[1], o.args[2]);
      end else if (kind == "agc") begin
        code = $fscanf(fd, "%d %d %d %d %d", o.args[0], o.args[1], o.args[2], o.args[3],
                       o.args[4]);
      end else if (kind != "reset") begin
        $fatal(1, "ops.txt: unknown operation %s", kind);
      end
      ops[line] = o;
    end
    $fclose(fd);
    if (stimulus.size() == 0 || stimulus.size() != expected.size()) begin
      $fatal(1, "stimulus and expected files do not match");
    end
  endtask

  // one register access, request in slot 11 so that a write lands at the end of slot 12
  task automatic bus(op_t o, int line);
    bit write;
    write = o.kind == "w" || o.kind == "ws";
    req.valid = 1'b1;
    req.write = write;
    req.addr  = o.addr;
    req.wdata = write ? o.data : '0;
    req.wstrb = write ? 4'hF : 4'h0;
    do @(posedge clk); while (!rsp.ready);
    check(rsp.err == o.err, $sformatf("round line %0d: %s %05h err %0b, expected %0b", line,
                                      o.kind, o.addr, rsp.err, o.err));
    if (!write && !o.err) begin
      check(rsp.rdata == o.data, $sformatf("round line %0d: read %05h = %08h, expected %08h",
                                           line, o.addr, rsp.rdata, o.data));
    end
    @(negedge clk);
    req = '0;
  endtask

  // A timed access of line L is requested in cycle args[0] of round L + 1, counted from its
  // slot 0, where -2 and -1 are slots 12 and 13 of round L. It runs beside the round loop.
  task automatic timed_bus(op_t o, int line);
    int request_slot;
    request_slot = (o.args[0] + 14) % 14;
    if (o.args[0] >= 0) begin
      while (round.slot != 0) @(negedge clk);
    end
    while (round.slot != request_slot) @(negedge clk);
    bus(o, line);
  endtask

  // Lockout pulses by round line. A round line runs from the slot 0 in which the loop below
  // checks its sample to the next slot 0, so a pulse counts in the round that closed its window.
  int line_now;
  int lockout_rounds_seen[$];
  int lockout_rounds_expected[$];

  function automatic string round_list(int rounds[$]);
    string text;
    text = "";
    foreach (rounds[k]) text = {text, k == 0 ? "" : ", ", $sformatf("%0d", rounds[k])};
    return rounds.size() == 0 ? "none" : text;
  endfunction

  always @(posedge clk) begin
    if (rst_n && lockout) begin
      lockout_rounds_seen.push_back(line_now);
      $display("lockout in round line %0d, slot %0d", line_now, round.slot);
      check(round.slot == 6, $sformatf("lockout pulse in slot %0d, expected slot 6", round.slot));
    end
  end

  initial begin
    int line;
    bit lockouts_match;
    passed = 0;
    failed = 0;
    mismatches = 0;
    cycle = 0;
    line_now = -1;
    req = '0;
    sample = '0;
    requant = 24'h30_20_10;
    agc_cfg = '{loop: 1'b0, window_log2: 4'd12, target: 9'd40, gain: 8'd16, lock_limit: 16'd2048};
    agc_restart = 1'b0;
    word_wr = 1'b0;
    word_wdata = '0;
    rst_n = 1'b0;
    load_files();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (line = 0; line < stimulus.size(); line++) begin
      bit is_reset;
      // slot 0: check the presented sample, then hand the round its sample
      while (round.slot != 0) @(negedge clk);
      line_now = line;
      if (out != expected[line].out) begin
        mismatches++;
        if (mismatches < 20) begin
          $error("round line %0d: sample %02h, expected %02h", line, out, expected[line].out);
        end
      end
      @(posedge clk);
      sample <= stimulus[line];
      is_reset = ops.exists(line) && ops[line].kind == "reset";

      // slot 7: a reset in mid traffic
      if (is_reset) begin
        while (round.slot != 7) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        continue;
      end

      // slot 11: agc word and lockout of the round, then any operation
      while (round.slot != 11) @(negedge clk);
      if (!expected[line].skip_word) begin
        check(word == expected[line].word, $sformatf("round line %0d: agc word %02h, expected %02h",
                                                     line, word, expected[line].word));
      end
      if (expected[line].lockout) lockout_rounds_expected.push_back(line);
      if (ops.exists(line)) begin
        op_t o;
        o = ops[line];
        if (o.kind == "w" || o.kind == "r") begin
          bus(o, line);
        end else if (o.kind == "ws" || o.kind == "rs") begin
          fork
            automatic op_t timed = o;
            automatic int timed_line = line;
            timed_bus(timed, timed_line);
          join_none
        end else begin
          while (round.slot != 12) @(negedge clk);
          @(posedge clk);
          if (o.kind == "requant") begin
            requant <= {8'(o.args[2]), 8'(o.args[1]), 8'(o.args[0])};
          end else begin
            agc_cfg <= '{loop: 1'(o.args[0]), window_log2: 4'(o.args[1]), target: 9'(o.args[2]),
                         gain: 8'(o.args[3]), lock_limit: 16'(o.args[4])};
            agc_restart <= 1'b1;
            @(posedge clk);
            agc_restart <= 1'b0;
          end
        end
      end
    end

    check(mismatches == 0, $sformatf("%0d sample mismatches", mismatches));

    // the level step must lock out, so a case without a lockout is no test of it
    check(lockout_rounds_expected.size() > 0, "the model predicts no lockout");
    lockouts_match = lockout_rounds_seen.size() == lockout_rounds_expected.size();
    foreach (lockout_rounds_expected[k]) begin
      if (lockouts_match && lockout_rounds_seen[k] != lockout_rounds_expected[k]) begin
        lockouts_match = 1'b0;
      end
    end
    check(lockouts_match, $sformatf("lockouts in round lines %s, expected %s",
                                    round_list(lockout_rounds_seen),
                                    round_list(lockout_rounds_expected)));
    $display("%0d rounds compared, lockouts in round lines %s", stimulus.size(),
             round_list(lockout_rounds_seen));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
