module tb_handoff_disable;
  import csh_pkg::*;
  import csh_model_pkg::*;
  import csh_model_acq_pkg::*;
  import csh_tb_pkg::*;
  import csh_tb_env_pkg::*;
  import csh_tb_acq_pkg::*;

  localparam int Channels = 28;
  localparam int RunMs = 14;
  localparam int TargetSat = 0;
  localparam real CarrierHz = 1561.098e6;
  localparam int Searches = 3;
  // the first search times the handoff; the next two put a disable now of their idle
  // channel this many cycles ahead of the acq_done that the first one gave
  localparam int HandoffChan[Searches] = '{4, 5, 6};
  localparam int DisableLead[Searches] = '{0, 30, 20};

  csh_tb_harness #(
    .LargeBuild (1'b0)
  ) u_harness ();

  csh_env env;
  csh_acq_env acq;
  longint done_after_start;

  // disable now of channel c with its write handshake in cycle target
  task automatic disable_at(int c, longint target);
    logic [1:0] resp;
    if (cycle >= target - 2) begin
      fail($sformatf("disable now of channel %0d set up too late", c));
      return;
    end
    while (cycle < target - 1) @(posedge env.host.vif.clk);
    env.host.write(csh_regs::commit(), 32'(c) | 32'h100, resp, 4'hF, 1'b1);
    check(resp == RESP_OKAY, $sformatf("disable now of channel %0d answered %0d", c, resp));
    env.model.commit(c, CmdDisableNow, '0, env.host.last_hs_cycle - round0_cycle);
    $display("disable now of idle channel %0d: handshake in cycle %0d", c, env.host.last_hs_cycle);
  endtask

  task automatic search(int k);
    csh_acq_cfg cfg;
    chan_cfg_t row;
    int tap_off[TAPS];
    int state;
    int gen;

    tap_off = '{128, 64, 0, -64, -128};
    row = env.sat_config(TargetSat, 0, tap_off);
    row.start_chip = '0;
    row.start_frac = '0;
    acq.write_row(HandoffChan[k], row);

    cfg = acq.sat_search(env.sats[TargetSat], acq.floats[k].offset, acq.floats[k].noncoherent - 1,
                         2.046e6, CarrierHz);
    cfg.windowed = 1'b1;
    cfg.hyp_first = 2659;
    cfg.hyp_count_m1 = 63;
    cfg.handoff = 1'b1;
    cfg.ho_chan = HandoffChan[k];
    acq.configure(cfg);
    acq.start(cfg);

    if (k > 0) begin
      longint predicted;
      predicted = cycle_of_round(acq.items[k].r0) + done_after_start;

      // the ring readers stay off the bus so that the write lands on its cycle, and the
      // model has judged the handoff before the disable now reaches it
      env.wait_cycle(predicted - 4000);
      env.poll_rings = 1'b0;
      acq.stop = 1'b1;
      check(acq.items[k].computed, $sformatf("search %0d: the model has not reached the handoff", k));
      disable_at(HandoffChan[k], predicted - DisableLead[k]);
      check(env.host.last_hs_cycle == predicted - DisableLead[k],
            $sformatf("search %0d: disable now %0d cycles before the predicted acq_done", k,
                      predicted - env.host.last_hs_cycle));
      acq.stop = 1'b0;
      env.poll_rings = 1'b1;
    end

    acq.wait_records(acq.deadline(k));
    if (k == 0) begin
      done_after_start = acq.items[0].done_cycle - cycle_of_round(acq.items[0].r0);
    end else begin
      longint late;
      late = acq.items[k].done_cycle - cycle_of_round(acq.items[k].r0) - done_after_start;
      $display("search %0d: acq_done %0d cycles after the first search's", k, late);
      // a search that ended sooner could have had its handoff served before the disable now
      check(late >= 0, $sformatf("search %0d: acq_done %0d cycles before the predicted cycle", k, -late));
    end
    check(acq.items[k].computed && acq.items[k].ho_tried &&
          acq.items[k].expect_rec.ho_result == HoStarted,
          $sformatf("search %0d: the model expected no started handoff", k));
    acq.check_irq(1'b0);

    // the channel starts at the handoff's index whether or not a disable now went first
    env.wait_round(longint'(acq.items[k].ho.start_index) + 8184);
    acq.chan_status(HandoffChan[k], state, gen);
    check(state == int'(ChTracking) && gen == 1,
          $sformatf("channel %0d after its handoff: state %0d generation %0d", HandoffChan[k], state, gen));
  endtask

  initial begin
    #1;
    env = new(u_harness.axil, u_harness.axi, 2, u_harness.misc, Channels);
    env.attach_band(0, u_harness.band_vif[0]);
    env.attach_band(1, u_harness.band_vif[1]);
    env.load_case();
    env.watchdog_limit = 64'd572_880 * (RunMs + 2);
    acq = new(env);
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

    env.set_lock(2, 3);
    env.set_prompts(1'b1);
    env.setup_ring(0, env.meas_ring);
    env.setup_ring(1, env.prompt_ring);
    acq.setup_ring();
    env.host.write_ok(csh_regs::irq_enable(), 32'h7FFF);
    env.tie_band(0, 0);
    env.tie_band(1, 0);
    env.set_epochs(env.start_index[0] + 6000, 10230);
    env.start_plan();

    for (int k = 0; k < Searches; k++) search(k);
    env.run_rounds(3 * 40920);
    env.drain();
    env.summary();
    for (int k = 0; k < Searches; k++) begin
      check(env.board.per_chan_prompts[HandoffChan[k]] >= 2,
            $sformatf("only %0d prompt records of channel %0d", env.board.per_chan_prompts[HandoffChan[k]],
                      HandoffChan[k]));
    end
    acq.report(Searches);
    check(acq.handoffs_started == Searches, $sformatf("%0d handoffs seen to start", acq.handoffs_started));
    env.report(20, Channels * 10);
    finish_test();
    $finish;
  end
endmodule
