module tb_acq_ring;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_model_acq_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_acq_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 17;
  localparam int TargetSat = 0;
  localparam longint Spacing = 122760;
  localparam int IrqRingError = 5;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_acq_env acq;

  task automatic ring_status(output logic [31:0] status, output logic [31:0] drops);
    env.host.read_ok(csh_regs::ring(ACQ_RING, 'h18), status);
    env.host.read_ok(csh_regs::ring(ACQ_RING, 'h1C), drops);
  endtask

  task automatic one_search(int k, bit written);
    csh_acq_cfg cfg;
    cfg = acq.sat_search(env.sats[TargetSat], acq.floats[0].offset + k * Spacing, 0, 1.023e6,
                         1575.42e6);
    cfg.windowed = 1'b1;
    cfg.hyp_first = 2007;
    cfg.hyp_count_m1 = 7;
    acq.configure(cfg);
    acq.start(cfg);
    acq.items[k].not_written = !written;
    acq.wait_records(acq.deadline(k));
    acq.check_irq(1'b0);
  endtask

  // a ring of 64 bytes holds one record: the second search's record is dropped, the
  // third meets a SLVERR, stops the ring and counts as dropped, the fourth is dropped at
  // the stopped ring, and the fifth is written after the restart; acq_done pulses for
  // every one
  initial begin
    logic [31:0] status;
    logic [31:0] drops;
    logic [31:0] pending;
    longint meas_before;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (RunMs + 4);
    acq = new(env);
    acq.ring = new("acquisition", 40'h30_0000_0000, 64, ACQ_RECORD_BYTES);
    acq.load_searches();

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.set_requant(0, 12, 26, 40);
    env.start_band(0);
    env.start_band(1);
    env.start_background();
    acq.run();
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    acq.setup_ring();
    env.host.write_ok(csh_regs::irq_enable(), 32'h7FFF);
    env.tie_band(0, 0);
    env.tie_band(1, 0);
    env.set_epochs(env.start_index[0] + 6000, 40920);

    // ring left unread: one record fits, the next is dropped
    acq.stop = 1'b1;
    one_search(0, 1'b1);
    one_search(1, 1'b0);
    ring_status(status, drops);
    check(drops == 1 && status[0] == 1'b0, $sformatf("full ring: DROPS %0d, STATUS %h", drops, status));
    acq.read_ring();
    check(acq.compared == 1, "the first record was not in the ring");

    // an error response stops the acquisition ring alone
    env.memory.add_error(40'h30_0000_0000, 40'h30_0000_003F, RESP_SLVERR);
    meas_before = env.meas_records;
    one_search(2, 1'b0);
    ring_status(status, drops);
    check(drops == 2, $sformatf("DROPS %0d after the record that failed, expected 2", drops));
    env.host.read_ok(csh_regs::irq_pending(), pending);
    check(pending[IrqRingError], "ring_error is not pending after the SLVERR");
    env.host.write_ok(csh_regs::irq_pending(), 32'd1 << IrqRingError);
    ring_status(status, drops);
    check(status[0] && status[2:1] == RESP_SLVERR,
          $sformatf("ring status %h after a SLVERR, expected stopped with response 2", status));
    one_search(3, 1'b0);
    ring_status(status, drops);
    check(drops == 3, $sformatf("DROPS %0d after a record at the stopped ring, expected 3", drops));
    check(env.meas_records > meas_before, "the measurement ring stopped with the acquisition ring");

    // restart, then a record is written again
    env.memory.clear_errors();
    env.host.write_ok(csh_regs::ring(ACQ_RING, 'h14), 32'h3);
    acq.stop = 1'b0;
    one_search(4, 1'b1);
    ring_status(status, drops);
    check(status[0] == 1'b0, "the ring did not restart");

    env.drain();
    acq.report(2);
    check(acq.done_rises == 5, $sformatf("%0d acq_done for 5 searches", acq.done_rises));
    env.report(0, Channels * 10);
    finish_test();
    $finish;
  end
endmodule
