module tb_acq_abort_sample;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_model_acq_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_acq_pkg::*;
  import csh_tb_timed_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 6;
  localparam int TargetSat = 0;
  localparam int Decimation = 20;
  localparam int StateIdle = 0;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_acq_env acq;
  csh_timed_host timed;

  function automatic csh_acq_cfg search();
    csh_acq_cfg cfg;
    cfg = acq.sat_search(env.sats[TargetSat], acq.floats[0].offset, 0, 1.023e6, 1575.42e6);
    cfg.now = 1'b1;
    cfg.windowed = 1'b1;
    cfg.hyp_first = 2007;
    cfg.hyp_count_m1 = 7;
    return cfg;
  endfunction

  // START acting in cycle start_at: the rounds whose slot 0 comes after the unit's answer
  // (start_at) are compared, so with NOW the capture begins in the next round, r0. The
  // start decision is made in slot 3 of r0 and ACQ_CAP_INDEX takes r0 at the end of it, so
  // a read that samples it in slot 3 returns 0 and one in slot 4 returns r0.
  task automatic start_at_cycle(longint start_at, int cap_slot, output longint r0);
    logic [31:0] index;
    timed.write_acting(acq_reg(ACQ_CMD), 32'd1, start_at, ROW_ACQ,
                       $sformatf("START acting in slot %0d", slot_of(start_at)));
    r0 = count_of_cycle(start_at) + 1;
    timed.read_sampling(acq_reg(ACQ_CAP_INDEX_LO), cycle_at(r0, cap_slot), ROW_ACQ,
                        $sformatf("ACQ_CAP_INDEX_LO in slot %0d", cap_slot), index);
    check(index == ((cap_slot >= 4) ? 32'(r0) : 32'd0),
          $sformatf("START acting in slot %0d: ACQ_CAP_INDEX_LO sampled in slot %0d of round %0d reads %0d",
                    slot_of(start_at), cap_slot, r0, index));
  endtask

  // ABORT acting in slot 4 of the last round of snapshot sample k, whose sample is offered
  // in slot 9 of that round. The engine must end the capture without offering the sample.
  // It is in STATE 7 in U + 2 alone, U = abort_at - 1, so with a read of ACQ_STATUS waiting
  // behind the ABORT, which samples in U + 4, the next START is taken in slot 0 of the next
  // round, and without it in slot 12 of the same round. The capture begins in the round
  // after the START.
  task automatic abort_case(int k, bit read_state, int cap_slot, input longint r0, output longint next_r0);
    longint abort_at;
    logic [31:0] status;
    timed.hold();
    abort_at = cycle_at(r0 + longint'(k * Decimation + Decimation - 1), 4);
    if (read_state) begin
      timed.write_then_read(acq_reg(ACQ_CMD), 32'd2, abort_at, ROW_ACQ, acq_reg(ACQ_STATUS), ROW_ACQ,
                            $sformatf("ABORT at snapshot sample %0d and ACQ_STATUS behind it", k), status);
      check(int'(status[2:0]) == StateIdle && status[31:16] == 16'd0,
            $sformatf("ACQ_STATUS %h sampled four cycles after the ABORT request", status));
      start_at_cycle(abort_at + 10, cap_slot, next_r0);
    end else begin
      timed.write_acting(acq_reg(ACQ_CMD), 32'd2, abort_at, ROW_ACQ,
                         $sformatf("ABORT acting in slot 4 of the last round of snapshot sample %0d", k));
      start_at_cycle(abort_at + 8, cap_slot, next_r0);
    end
    timed.let_go();
    $display("round %0d: capture from round %0d aborted in slot 4 at snapshot sample %0d, START in slot %0d%s",
             count_of_cycle(abort_at), r0, k, read_state ? 0 : 12, read_state ? " after ACQ_STATUS" : "");
    acq.reg_read(ACQ_STATUS, status);
    check(int'(status[2:0]) inside {1, 2} && status[31:16] == 16'd0,
          $sformatf("ACQ_STATUS %h after the START that follows the abort", status));
  endtask

  initial begin
    csh_acq_cfg cfg;
    csh_acq_search_item item;
    longint r0;
    logic [31:0] status;
    logic [31:0] wr;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (RunMs + 4);
    acq = new(env);
    acq.load_searches();
    timed = new(env.host);

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.start_background();
    acq.run();
    env.set_requant(0, 12, 26, 40);
    fork
      env.start_band(0);
      env.start_band(1);
    join
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    acq.setup_ring();
    env.host.write_ok(csh_regs::irq_enable(), 32'h7FFF);
    for (int b = 0; b < 2; b++) env.tie_band(b, 0);
    env.set_epochs(env.start_index[0] + 6000, 40920);

    cfg = search();
    acq.configure(cfg);

    // every capture but the last is aborted, and the last runs to its record
    timed.hold();
    start_at_cycle(cycle_at(count_of_cycle(cycle) + 2, 12), 4, r0);
    timed.let_go();
    for (int k = 2; k <= 6; k++) begin
      longint next_r0;
      abort_case(k, k % 2 == 0, (k == 4 || k == 5) ? 4 : 3, r0, next_r0);
      r0 = next_r0;
    end
    check(acq.done_rises == 0, "acq_done rose for an aborted search");
    item = new();
    item.cfg = cfg.copy();
    item.r0 = r0;
    item.late_start = 1'b0;
    if (!acq.amodel.keep(cfg, r0)) fail("the model passed the capture start before the START");
    acq.items.push_back(item);
    acq.wait_records(acq.deadline(0));
    acq.reg_read(ACQ_STATUS, status);
    check(status[31:16] == 16'd1, $sformatf("SEARCHES %0d after one whole search", status[31:16]));
    env.host.read_ok(csh_regs::ring(ACQ_RING, 'h0C), wr);
    check(wr == 32'(ACQ_RECORD_BYTES), $sformatf("acquisition ring WR %0d after one record", wr));
    check(acq.done_rises == 1, $sformatf("acq_done rose %0d times for one search", acq.done_rises));

    $display("%0d timed register accesses", timed.accesses);
    acq.report(1);
    env.drain(200);
    env.report(0, 0);
    finish_test();
    $finish;
  end
endmodule
