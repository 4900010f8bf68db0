module tb_ring_errors;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;

  localparam int Channels = 28;
  localparam int RingError = 5;
  localparam int StatusStopped = 0;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;

  // waits until a ring reports STOPPED (or has left it) and returns its STATUS
  task automatic wait_stopped(int r, bit stopped, output logic [31:0] status);
    int guard;
    guard = 0;
    do begin
      env.run_rounds(200);
      env.ring_reg(r, RING_STATUS, status);
      if (++guard > 400) begin
        fail($sformatf("ring %0d never reached STOPPED = %0d", r, stopped));
        return;
      end
    end while (status[StatusStopped] != stopped || (!stopped && status[3]));
  endtask

  task automatic check_irq(int source, bit expect_set);
    logic [31:0] pending;
    env.host.read_ok(csh_regs::irq_pending(), pending);
    check(pending[source] == expect_set,
          $sformatf("IRQ_PENDING bit %0d is %0d", source, pending[source]));
    if (pending[source]) env.host.write_ok(csh_regs::irq_pending(), 32'(1) << source);
  endtask

  // one ring stopped by an error response while the other goes on
  task automatic error_phase(int r, logic [1:0] resp);
    csh_ring ring;
    logic [31:0] status;
    logic [31:0] wr_stopped;
    logic [31:0] wr_later;
    int other_before;
    ring = (r == 0) ? env.meas_ring : env.prompt_ring;
    check_irq(RingError, 1'b0);
    env.memory.add_error(ring.base, ring.base + ring.size_bytes - 1, resp);
    wait_stopped(r, 1'b1, status);
    check(status[2:1] == resp, $sformatf("ring %0d STATUS.RESP %0d, expected %0d", r,
                                         status[2:1], resp));
    check_irq(RingError, 1'b1);
    env.ring_reg(r, RING_WR, wr_stopped);
    other_before = (r == 0) ? env.prompt_records : env.meas_records;
    env.run_rounds(40920);
    env.ring_reg(r, RING_WR, wr_later);
    check(wr_later == wr_stopped, $sformatf("ring %0d WR moved while stopped", r));
    check(((r == 0) ? env.prompt_records : env.meas_records) > other_before,
          $sformatf("the other ring stalled while ring %0d was stopped", r));
    $display("ring %0d stopped with response %0d, the other ring went on", r, resp);
    env.memory.clear_errors();
    env.host.write_ok(csh_regs::ring(r, RING_CTRL), 32'h3);
    wait_stopped(r, 1'b0, status);
  endtask

  initial begin
    logic [31:0] drops[2];
    logic [31:0] skips;
    logic [31:0] epoch_count;
    logic [31:0] value;
    int full_before;

    // the harness sets its band handles at time 0

    #1;

    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    // small prompt ring, so that it fills while it is not read
    env.prompt_ring = new("prompt", 40'h20_0000_0F00, 8 * 45, PROMPT_RECORD_BYTES);
    env.meas_ring = new("measurement", 40'h10_0000_0A00, 8 * 1200, meas_record_bytes(Channels));
    env.load_case();
    // measurement records lost to error responses are neither written nor skipped
    env.board.check_skipped = 1'b0;
    env.watchdog_limit = 64'd572_880 * 14;
    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.standard_start();
    env.board.allow_gaps = 1'b1;
    env.run_rounds(60000);

    error_phase(1, RESP_SLVERR);
    env.run_rounds(20000);
    error_phase(0, RESP_DECERR);
    env.run_rounds(20000);

    // the prompt ring left unread fills up and drops
    env.ring_reg(1, RING_DROPS, value);
    full_before = int'(value);
    env.ring_read_on[1] = 1'b0;
    env.run_rounds(3 * 40920);
    env.ring_reg(1, RING_DROPS, value);
    check(int'(value) > full_before + 3,
          $sformatf("full prompt ring dropped %0d records", int'(value) - full_before));
    $display("full prompt ring dropped %0d records", int'(value) - full_before);
    // reading again, long enough that the records compared reach the report's minimum
    env.ring_read_on[1] = 1'b1;
    env.run_rounds(3 * 40920);

    // every record offered is written or dropped
    env.host.write_ok(csh_regs::tb_ctrl(), 32'd0);
    env.drain();
    env.ring_reg(0, RING_DROPS, drops[0]);
    env.ring_reg(1, RING_DROPS, drops[1]);
    env.host.read_ok(csh_regs::meas_skips(), skips);
    env.host.read_ok(csh_regs::epoch_count(), epoch_count);
    $display("measurement: %0d written, %0d dropped, %0d skipped, last epoch %0d",
             env.meas_records, drops[0], skips, epoch_count);
    $display("prompt: %0d written, %0d dropped, %0d expected records missing",
             env.prompt_records, drops[1], env.board.prompt_gaps);
    check(longint'(env.meas_records) + drops[0] + skips == longint'(epoch_count) + 1,
          "measurement records written, dropped and skipped do not add up to the epochs");
    check(longint'(env.board.prompt_gaps) == longint'(drops[1]),
          "prompt records missing from the ring differ from DROPS");
    check(drops[0] > 0 && drops[1] > 0, "no record was dropped");
    check(env.irq_rises[IrqErrors] >= 2, $sformatf("error interrupt rose %0d times",
                                                   env.irq_rises[IrqErrors]));
    env.report(30, Channels * 10);
    finish_test();
    $finish;
  end
endmodule
