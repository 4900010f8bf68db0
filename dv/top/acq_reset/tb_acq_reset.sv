module tb_acq_reset;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_model_acq_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_acq_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 12;
  localparam int TargetSat = 0;
  localparam int ResetCycles = 20;
  localparam logic [31:0] SearchReset = 32'h0600_0000;

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_acq_env acq;

  task automatic bring_up();
    env.set_requant(0, 12, 26, 40);
    fork
      env.start_band(0);
      env.start_band(1);
    join
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    acq.setup_ring();
    env.host.write_ok(csh_regs::irq_enable(), 32'h7FFF);
    for (int b = 0; b < 2; b++) env.tie_band(b, env.bands[b].seg_start.size() - 1);
    env.set_epochs(env.start_index[0] + 6000, 40920);
  endtask

  function automatic csh_acq_cfg search(bit windowed);
    csh_acq_cfg cfg;
    cfg = acq.sat_search(env.sats[TargetSat], acq.floats[0].offset, 0, 1.023e6, 1575.42e6);
    cfg.windowed = windowed;
    cfg.hyp_first = 2007;
    cfg.hyp_count_m1 = 7;
    return cfg;
  endfunction

  // the core reset falls while the search core runs; a read of ACQ_STATUS is presented
  // in the cycle in which rst_ni rises
  task automatic reset_in_search();
    logic [31:0] status;
    int guard;
    int accepted;
    bit done;
    guard = 0;
    do begin
      acq.reg_read(ACQ_STATUS, status);
      env.wait_cycles(200);
      guard++;
    end while (status[2:0] != 3'd3 && guard < 20000);
    check(status[2:0] == 3'd3, $sformatf("the search never reached STATE 3 (%h)", status));
    env.wait_cycles(5000);
    acq.reg_read(ACQ_STATUS, status);
    check(status[2:0] == 3'd3, "the search ended before the reset");

    // The ring reader stays off until the rings are set up again, because a reset
    // clears SIZE and an RD write to an unsized ring is refused.
    env.pause_polling();
    env.host.lock.get(1);
    foreach (env.bands[b]) env.bands[b].stop();
    @(negedge u_harness.clk);
    u_harness.rst_n = 1'b0;
    $display("core reset in round %0d during the search", round_now());
    for (int k = 0; k < ResetCycles; k++) begin
      @(negedge u_harness.clk);
      check(!u_harness.axil.awready && !u_harness.axil.wready && !u_harness.axil.arready,
            "AXI4-Lite slave ready during the core reset");
    end
    @(posedge u_harness.band_io[0].clk);
    @(negedge u_harness.clk);
    u_harness.rst_n = 1'b1;
    u_harness.axil.arvalid = 1'b1;
    u_harness.axil.araddr = acq_reg(ACQ_STATUS);
    accepted = 0;
    done = 1'b0;
    while (!done && accepted < 20) begin
      @(posedge u_harness.clk);
      accepted++;
      done = u_harness.axil.arready;
    end
    @(negedge u_harness.clk);
    u_harness.axil.arvalid = 1'b0;
    u_harness.axil.rready = 1'b1;
    check(done && accepted <= 4, $sformatf("read of the first cycle accepted at edge %0d", accepted));
    guard = 0;
    do begin
      @(posedge u_harness.clk);
      guard++;
    end while (!u_harness.axil.rvalid && guard < 100);
    check(u_harness.axil.rvalid && u_harness.axil.rresp == RESP_OKAY && u_harness.axil.rdata == '0,
          $sformatf("first-cycle read of ACQ_STATUS gave %h resp %0d", u_harness.axil.rdata,
                    u_harness.axil.rresp));
    @(negedge u_harness.clk);
    u_harness.axil.rready = 1'b0;
    env.host.lock.put(1);
  endtask

  initial begin
    csh_acq_cfg cfg;
    logic [31:0] value;

    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (RunMs + 4);
    acq = new(env);
    acq.load_searches();

    u_harness.rst_n = 1'b0;
    env.power_up();
    u_harness.rst_n = 1'b1;
    env.wait_cycles(8);
    env.start_background();
    acq.run();
    bring_up();

    // a full search of the 1,023-chip code keeps the core busy for about 262,000 cycles
    cfg = search(1'b0);
    acq.configure(cfg);
    acq.start(cfg);
    reset_in_search();

    // the search is lost: no record, no acq_done, every register at its reset value
    env.restart_model();
    acq.restart();
    env.read_value(acq_reg(ACQ_CODE), 32'd1022, '1, "ACQ_CODE after reset");
    env.read_value(acq_reg(ACQ_SEARCH), SearchReset, '1, "ACQ_SEARCH after reset");
    env.read_value(acq_reg(ACQ_THRESHOLD), 32'h100, '1, "ACQ_THRESHOLD after reset");
    env.read_value(acq_reg(ACQ_CAP_INDEX_LO), 32'd0, '1, "ACQ_CAP_INDEX_LO after reset");
    env.read_value(acq_reg(ACQ_HO_INDEX_LO), 32'd0, '1, "ACQ_HO_INDEX_LO after reset");
    env.read_value(csh_regs::ring(ACQ_RING, 'h0C), 32'd0, '1, "acquisition ring WR after reset");
    foreach (env.bands[b]) env.bands[b].file_pos = 0;
    bring_up();
    env.poll_rings = 1'b1;
    check(acq.done_rises == 0, "acq_done rose for the search lost to the reset");

    // a search after the reset runs normally
    cfg = search(1'b1);
    acq.configure(cfg);
    acq.start(cfg);
    acq.wait_records(acq.deadline(0));
    acq.reg_read(ACQ_STATUS, value);
    check(value[2:0] == 3'd0 && value[31:16] == 16'd1,
          $sformatf("ACQ_STATUS %h after the search, expected idle and one search", value));
    if (acq.seen.size() > 0) acq.check_float(acq.seen[0], cfg, acq.floats[0], 0.0);
    env.drain();
    acq.report(1);
    env.report(0, Channels * 2);
    finish_test();
    $finish;
  end
endmodule
