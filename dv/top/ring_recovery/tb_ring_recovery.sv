module tb_ring_recovery;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_regs_pkg::*;

  localparam int Channels = 28;
  localparam int PromptRingBytes = 512;
  localparam logic [19:0] AddrMeasSkips = 20'(CSH_RING_MEAS_SKIPS);
  localparam logic [19:0] AddrEpochCount = 20'(CSH_TB_EPOCH_COUNT);

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  task automatic ring_status(int r, output logic [31:0] status);
    env.host.read_ok(csh_regs::ring(r, RING_STATUS), status);
  endtask

  task automatic ring_wr(int r, output logic [31:0] wr);
    env.host.read_ok(csh_regs::ring(r, RING_WR), wr);
  endtask

  // an error response on ring r while the other ring goes on, then a restart
  task automatic error_phase(int r, logic [1:0] resp);
    csh_ring ring;
    int other;
    logic [31:0] status;
    logic [31:0] wr_stop;
    logic [31:0] wr;
    logic [31:0] pending;
    int other_before;
    int guard;

    ring = (r == 0) ? env.meas_ring : env.prompt_ring;
    other = 1 - r;
    env.host.write_ok(csh_regs::irq_pending(), 32'h3FFF);
    env.memory.add_error(ring.base, ring.base + ring.size_bytes - 1, resp);
    guard = 0;
    do begin
      env.run_rounds(200);
      ring_status(r, status);
      if (++guard > 200) $fatal(1, "ring %0d never stopped on response %0d", r, resp);
    end while (!status[0]);
    check(status[2:1] == resp, $sformatf("ring %0d STATUS.RESP %0d, expected %0d", r, status[2:1], resp));
    env.host.read_ok(csh_regs::irq_pending(), pending);
    check(|(pending & CSH_IRQ_RING_ERROR), $sformatf("no ring_error interrupt for ring %0d", r));
    check(u_harness.misc.irq[IrqErrors] === 1'b1, "irq_o of the error group low after a ring error");

    // the stopped ring writes nothing, the other goes on
    env.run_rounds(300);
    ring_wr(r, wr_stop);
    other_before = (other == 0) ? env.meas_records : env.prompt_records;
    env.run_rounds(3 * 4092);
    ring_wr(r, wr);
    check(wr == wr_stop, $sformatf("stopped ring %0d moved WR from %0d to %0d", r, wr_stop, wr));
    ring_status(r, status);
    check(status[0], $sformatf("ring %0d restarted without ERR_CLEAR", r));
    check(((other == 0) ? env.meas_records : env.prompt_records) > other_before,
          $sformatf("ring %0d stopped while ring %0d had the error", other, r));

    // restart by ERR_CLEAR once the memory answers again
    env.memory.clear_errors();
    env.host.write_ok(csh_regs::ring(r, RING_CTRL), 32'h3);
    guard = 0;
    do begin
      env.run_rounds(50);
      ring_status(r, status);
      if (++guard > 100) $fatal(1, "ring %0d never restarted", r);
    end while (status[0] || status[3]);
    env.read_value(csh_regs::ring(r, RING_CTRL), 32'h1, '1, "CTRL after ERR_CLEAR");
    other_before = (r == 0) ? env.meas_records : env.prompt_records;
    env.run_rounds(3 * 4092);
    check(((r == 0) ? env.meas_records : env.prompt_records) > other_before,
          $sformatf("ring %0d wrote nothing after its restart", r));
  endtask

  // the prompt ring left full drops and counts records and overwrites nothing
  task automatic full_phase();
    logic [31:0] drops_before;
    logic [31:0] drops;
    logic [31:0] wr;
    logic [63:0] snapshot[];
    logic [31:0] status;
    int words;
    int guard;

    env.host.read_ok(csh_regs::ring(1, RING_DROPS), drops_before);
    env.ring_read_on[1] = 1'b0;
    guard = 0;
    do begin
      env.run_rounds(4092);
      ring_wr(1, wr);
      if (++guard > 20) $fatal(1, "prompt ring never filled");
    end while ((longint'(wr) - env.prompt_ring.rd + PromptRingBytes) % PromptRingBytes <=
               PromptRingBytes - 8 - 32);
    words = PromptRingBytes / 8;
    snapshot = new[words];
    for (int k = 0; k < words; k++) snapshot[k] = env.memory.read64(env.prompt_ring.base + 8 * k);
    ring_wr(1, wr);
    $display("prompt ring full: RD %0d WR %0d", env.prompt_ring.rd, wr);
    check((longint'(wr) - env.prompt_ring.rd + PromptRingBytes) % PromptRingBytes > PromptRingBytes - 8 - 32,
          $sformatf("prompt ring not full: RD %0d WR %0d", env.prompt_ring.rd, wr));
    env.run_rounds(4 * 4092);
    for (int k = 0; k < words; k++) begin
      check(env.memory.read64(env.prompt_ring.base + 8 * k) === snapshot[k],
            $sformatf("full prompt ring word %0d overwritten", k));
    end
    env.host.read_ok(csh_regs::ring(1, RING_DROPS), drops);
    check(drops > drops_before + 10, $sformatf("full prompt ring dropped %0d records", drops - drops_before));
    ring_status(1, status);
    check(!status[0], "full ring reported as stopped");
    env.ring_read_on[1] = 1'b1;
  endtask

  initial begin
    logic [31:0] status;
    logic [31:0] drops[2];
    logic [31:0] skips;
    logic [31:0] prompt_fifo_drops;
    logic [31:0] epoch_count;
    int guard;

    // the harness sets its band handles at time 0

    #1;

    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);

    env.prompts_may_drop = 1'b1;
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.prompt_ring = new("prompt", 40'h20_0000_0000, PromptRingBytes, PROMPT_RECORD_BYTES);
    env.load_case();
    // measurement records lost to error responses are neither written nor skipped
    env.board.check_skipped = 1'b0;
    env.watchdog_limit = 64'd572_880 * 5;
    env.memory.aw_delay = new(8, 50);
    env.memory.w_delay = new(6, 40);
    env.memory.b_delay = new(12, 60);

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.bring_up(3000, 4092);
    env.start_background();
    env.start_plan();
    env.run_rounds(3 * 4092);

    error_phase(0, RESP_SLVERR);
    error_phase(1, RESP_DECERR);
    full_phase();
    env.run_rounds(3 * 4092);

    // every epoch is written, skipped or dropped, every dump written or dropped
    env.host.write_ok(csh_regs::tb_ctrl(), 32'd0);
    env.drain(2000);
    env.compare_prompts();
    env.host.read_ok(AddrEpochCount, epoch_count);
    for (int r = 0; r < 2; r++) env.host.read_ok(csh_regs::ring(r, RING_DROPS), drops[r]);
    env.host.read_ok(AddrMeasSkips, skips);
    env.host.read_ok(20'(CSH_PROMPT_DROPS), prompt_fifo_drops);
    $display("epochs %0d: %0d records written, %0d dropped, %0d skipped", epoch_count + 1,
             env.meas_records, drops[0], skips);
    $display("prompt records: %0d written, %0d dropped by the ring, %0d at the dump manager, %0d missing against the model",
             env.prompt_records, drops[1], prompt_fifo_drops, env.prompt_missing);
    check(longint'(epoch_count) + 1 == longint'(env.meas_records) + drops[0] + skips,
          "measurement records do not add up");
    check(drops[0] > 0 && drops[1] > 0, "no records dropped by the errors");
    check(longint'(env.prompt_missing) == longint'(drops[1]) + longint'(prompt_fifo_drops),
          "prompt records missing from the ring do not match the drop counts");
    $display("model: %0d prompt records, %0d measurement entries compared; memory: %0d bursts, %0d error responses",
             env.prompt_matched, env.board.meas_compared, env.memory.bursts, env.memory.errors_sent);
    check(env.prompt_matched >= 80 && env.board.meas_compared >= 400,
          "too few records compared with the model");
    finish_test();
    $finish;
  end
endmodule
