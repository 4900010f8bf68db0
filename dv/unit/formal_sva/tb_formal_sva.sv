`timescale 1ns / 1ps

// The checkers of formal/ are bound onto the four units below. Each unit gets random legal
// traffic and a few resets, so every bound assertion is evaluated in simulation as well.
module tb_formal_sva;
  import csh_pkg::*;

  localparam int unsigned Cycles = 40_000;
  localparam int unsigned WatchdogCycles = 60_000;
  localparam int unsigned ArbLanes = 6;
  localparam int unsigned DumpLanes = 3;
  localparam int unsigned LaneBands = 2;
  localparam int unsigned FifoWidth = 2;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoDropW = 2;

  int passed = 0;
  int failed = 0;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // core clock and reset, with two resets in mid-traffic
  // the reset falls after time 0, so that every flop sees its edge whatever its start value
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles", WatchdogCycles);
    end
  end

  initial begin
    #0.5 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 3) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 3) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
  end

  // update arbiter: four sources that hold a record until it is taken
  logic        [         3:0] arb_valid;
  update_t     [         3:0] arb_src;
  logic        [         3:0] arb_ready;
  logic        [ArbLanes-1:0] arb_lane_valid;
  update_t                    arb_lane_upd;
  int unsigned                arb_delivered = 0;

  csh_update_arb #(
      .NumLanes(ArbLanes)
  ) u_arb (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .src_valid_i (arb_valid),
      .src_i       (arb_src),
      .src_ready_o (arb_ready),
      .lane_valid_o(arb_lane_valid),
      .lane_upd_o  (arb_lane_upd)
  );

  function automatic update_t random_update(int unsigned channels);
    update_t rec;
    for (int w = 0; w < $bits(update_t); w += 32) begin
      rec[w+:32] = $urandom();
    end
    rec.chan = chan_t'($urandom_range(channels - 1));
    return rec;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_valid <= '0;
    end else begin
      for (int s = 0; s < 4; s++) begin
        if ((!arb_valid[s] || arb_ready[s]) && $urandom_range(99) < 45) begin
          arb_valid[s] <= 1'b1;
          arb_src[s]   <= random_update(ArbLanes * SLOTS);
        end else if (arb_ready[s]) begin
          arb_valid[s] <= 1'b0;
        end
      end
      if (arb_lane_valid != '0) begin
        arb_delivered++;
      end
    end
  end

  // async FIFO: the read clock runs slower than the write clock, then faster; resets in
  // mid-traffic are left to the FIFO's own test, because the checker counts from the first reset
  logic                        fifo_wr_clk = 1'b0;
  logic                        fifo_rd_clk = 1'b0;
  logic                        fifo_wr_rst_n = 1'b1;
  logic                        fifo_rd_rst_n = 1'b1;
  logic                        fifo_wr_valid;
  logic        [FifoWidth-1:0] fifo_wr_data;
  logic                        fifo_wr_full;
  logic                        fifo_wr_drop;
  logic                        fifo_wr_in_reset;
  logic                        fifo_rd_pop;
  logic        [FifoWidth-1:0] fifo_rd_data;
  logic                        fifo_rd_gap;
  logic        [FifoDropW-1:0] fifo_rd_drop_count;
  logic                        fifo_rd_empty;
  logic        [          3:0] fifo_rd_level;
  logic                        fifo_rd_in_reset;
  realtime                     fifo_rd_half = 5.3ns;
  int unsigned                 fifo_pops = 0;
  int unsigned                 fifo_drops = 0;
  int unsigned                 fifo_gaps = 0;

  always #1.7ns fifo_wr_clk = ~fifo_wr_clk;
  always #(fifo_rd_half) fifo_rd_clk = ~fifo_rd_clk;

  csh_async_fifo #(
      .Width(FifoWidth),
      .Depth(FifoDepth),
      .DropW(FifoDropW)
  ) u_fifo (
      .wr_clk_i       (fifo_wr_clk),
      .wr_rst_ni      (fifo_wr_rst_n),
      .wr_valid_i     (fifo_wr_valid),
      .wr_data_i      (fifo_wr_data),
      .wr_full_o      (fifo_wr_full),
      .wr_drop_o      (fifo_wr_drop),
      .wr_in_reset_o  (fifo_wr_in_reset),
      .rd_clk_i       (fifo_rd_clk),
      .rd_rst_ni      (fifo_rd_rst_n),
      .rd_pop_i       (fifo_rd_pop),
      .rd_data_o      (fifo_rd_data),
      .rd_gap_o       (fifo_rd_gap),
      .rd_drop_count_o(fifo_rd_drop_count),
      .rd_empty_o     (fifo_rd_empty),
      .rd_level_o     (fifo_rd_level),
      .rd_in_reset_o  (fifo_rd_in_reset)
  );

  initial begin
    #0.5ns;
    fifo_wr_rst_n = 1'b0;
    fifo_rd_rst_n = 1'b0;
    #19.5ns;
    fifo_wr_rst_n = 1'b1;
    fifo_rd_rst_n = 1'b1;
    #30us;
    fifo_rd_half = 0.9ns;
  end

  always @(posedge fifo_wr_clk) begin
    fifo_wr_valid <= $urandom_range(99) < 80;
    fifo_wr_data  <= FifoWidth'($urandom());
    if (fifo_wr_drop) begin
      fifo_drops++;
    end
  end

  // a pop is only asked for while the FIFO shows an entry
  always @(negedge fifo_rd_clk) begin
    fifo_rd_pop = !fifo_rd_empty && $urandom_range(99) < 70;
  end

  always @(posedge fifo_rd_clk) begin
    if (fifo_rd_pop && !fifo_rd_empty) begin
      fifo_pops++;
      if (fifo_rd_gap) begin
        fifo_gaps++;
      end
    end
  end

  // dump manager: each lane offers its channels' dumps in turn and holds each until taken
  logic        [DumpLanes-1:0] dump_lane_valid;
  dump_t       [DumpLanes-1:0] dump_lane;
  logic        [DumpLanes-1:0] dump_lane_ready;
  logic                        dump_out_valid;
  dump_t                       dump_out;
  logic                        dump_out_ready;
  logic                        dump_prompt_valid;
  prompt_rec_t                 dump_prompt;
  logic                        dump_upd_valid;
  update_t                     dump_upd;
  reg_rsp_t                    dump_reg_rsp;
  logic                        dump_irq;
  slot_t       [DumpLanes-1:0] dump_next_slot;
  int unsigned                 dump_forwarded = 0;

  csh_dump_mgr #(
      .NumLanes(DumpLanes)
  ) u_dump (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .round_i             ('0),
      .reg_req_i           ('0),
      .reg_rsp_o           (dump_reg_rsp),
      .lane_dump_valid_i   (dump_lane_valid),
      .lane_dump_i         (dump_lane),
      .lane_dump_ready_o   (dump_lane_ready),
      .dump_valid_o        (dump_out_valid),
      .dump_o              (dump_out),
      .dump_ready_i        (dump_out_ready),
      .prompt_valid_o      (dump_prompt_valid),
      .prompt_o            (dump_prompt),
      .prompt_ready_i      (1'b1),
      .upd_valid_o         (dump_upd_valid),
      .upd_o               (dump_upd),
      .upd_ready_i         (1'b1),
      .irq_prompt_dropped_o(dump_irq)
  );

  function automatic dump_t random_dump(int unsigned lane, slot_t slot);
    dump_t dump;
    for (int w = 0; w < $bits(dump_t); w += 32) begin
      dump[w+:32] = $urandom();
    end
    dump.chan = chan_t'(lane * SLOTS + slot);
    dump.flags.first = 1'b0;
    return dump;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_lane_valid <= '0;
      dump_next_slot  <= '0;
      dump_out_ready  <= 1'b0;
    end else begin
      dump_out_ready <= $urandom_range(99) < 60;
      for (int l = 0; l < DumpLanes; l++) begin
        if ((!dump_lane_valid[l] || dump_lane_ready[l]) && $urandom_range(99) < 50) begin
          dump_lane_valid[l] <= 1'b1;
          dump_lane[l] <= random_dump(l, dump_next_slot[l]);
          dump_next_slot[l] <= dump_next_slot[l] == slot_t'(SLOTS - 1) ? '0
              : dump_next_slot[l] + 1'b1;
        end else if (dump_lane_ready[l]) begin
          dump_lane_valid[l] <= 1'b0;
        end
      end
      if (dump_out_valid && dump_out_ready) begin
        dump_forwarded++;
      end
    end
  end

  // correlator lane: rounds of 14 slots, random commits held until taken, some of them
  // replacing an armed commit, and random samples, updates and dump backpressure
  slot_t                        round_slot;
  index_t                       round_index;
  round_t                       lane_round;
  sample3_t     [LaneBands-1:0] lane_samples;
  logic                         lane_commit_valid;
  commit_req_t                  lane_commit;
  logic                         lane_commit_ready;
  slot_status_t [    SLOTS-1:0] lane_status;
  lane_event_t                  lane_event;
  logic                         lane_upd_valid;
  update_t                      lane_upd;
  logic                         lane_dump_valid;
  dump_t                        lane_dump;
  logic                         lane_dump_ready;
  meas_entry_t                  lane_meas;
  int unsigned                  lane_commits = 0;
  int unsigned                  lane_replaced = 0;
  int unsigned                  lane_flips = 0;
  int unsigned                  lane_dumps = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_slot  <= '0;
      round_index <= '0;
    end else if (round_slot == slot_t'(SLOTS - 1)) begin
      round_slot  <= '0;
      round_index <= round_index + 1'b1;
    end else begin
      round_slot <= round_slot + 1'b1;
    end
  end

  assign lane_round.slot = round_slot;
  assign lane_round.index = round_index;
  assign lane_round.start = round_slot == '0;
  assign lane_round.meas_epoch = round_index[5:0] == '0;

  csh_corr_lane #(
      .LaneIndex(0),
      .NumBands (LaneBands)
  ) u_lane (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .round_i       (lane_round),
      .samples_i     (lane_samples),
      .commit_valid_i(lane_commit_valid),
      .commit_i      (lane_commit),
      .commit_ready_o(lane_commit_ready),
      .slot_status_o (lane_status),
      .event_o       (lane_event),
      .upd_valid_i   (lane_upd_valid),
      .upd_i         (lane_upd),
      .dump_valid_o  (lane_dump_valid),
      .dump_o        (lane_dump),
      .dump_ready_i  (lane_dump_ready),
      .meas_hold_i   (1'b0),
      .meas_rd_en_i  (1'b0),
      .meas_rd_slot_i('0),
      .meas_rd_data_o(lane_meas),
      .code_ram_req_i('0),
      .code_ram_rsp_o()
  );

  // short codes and a fast code NCO, so that epochs and commits come often
  function automatic chan_cfg_t random_cfg(index_t now);
    chan_cfg_t cfg;
    for (int w = 0; w < $bits(chan_cfg_t); w += 32) begin
      cfg[w+:32] = $urandom();
    end
    cfg.code.src = CodeLfsr;
    cfg.code.len_m1 = CHIP_W'($urandom_range(7, 3));
    cfg.code.seg_chip = CHIP_W'($urandom_range(cfg.code.len_m1));
    for (int r = 0; r < 2; r++) begin
      cfg.code.lfsr[r].len_m1 = LFSR_LEN_W'($urandom_range(12, 3));
    end
    for (int k = 0; k < TAPS; k++) begin
      cfg.code.tap_off[k] = TAP_OFF_W'($urandom_range(512) - 256);
    end
    cfg.band = BAND_W'($urandom_range(LaneBands - 1));
    cfg.disable_ch = $urandom_range(99) < 5;
    cfg.code_freq = 32'h4000_0000 + ($urandom() >> 2);
    cfg.start_index = now + index_t'($urandom_range(4));
    cfg.start_chip = CHIP_W'($urandom_range(cfg.code.len_m1));
    return cfg;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_commit_valid <= 1'b0;
    end else if (lane_commit_valid && !lane_commit_ready) begin
      lane_commit_valid <= 1'b1;
    end else if ($urandom_range(99) < 8) begin
      lane_commit_valid <= 1'b1;
      lane_commit.slot  <= slot_t'($urandom_range(SLOTS - 1));
      lane_commit.cmd   <= $urandom_range(99) < 8 ? CmdDisableNow : CmdCommit;
      lane_commit.cfg   <= random_cfg(round_index);
    end else begin
      lane_commit_valid <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_upd_valid  <= 1'b0;
      lane_dump_ready <= 1'b0;
    end else begin
      lane_dump_ready <= $urandom_range(99) < 80;
      lane_upd_valid <= $urandom_range(99) < 3;
      lane_upd <= random_update(SLOTS);
      lane_upd.apply_index <= round_index + index_t'($urandom_range(3));
      lane_upd.host <= 1'b1;
      lane_upd.code_freq <= 32'h4000_0000 + ($urandom() >> 2);
      for (int b = 0; b < LaneBands; b++) begin
        lane_samples[b] <= sample3_t'($urandom());
        lane_samples[b].valid <= $urandom_range(99) < 95;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (lane_commit_valid && lane_commit_ready && lane_commit.cmd == CmdCommit) begin
        lane_commits++;
        if (lane_status[lane_commit.slot].commit_pending) begin
          lane_replaced++;
        end
      end
      lane_flips += $countones(u_lane.u_fv.flipped);
      if (lane_dump_valid && lane_dump_ready) begin
        lane_dumps++;
      end
    end
  end

  // the bound checkers raise their own errors, these counts show that each saw traffic
  initial begin
    wait (cycle == Cycles);
    check(arb_delivered > 1000, $sformatf("update records delivered: %0d", arb_delivered));
    check(fifo_pops > 1000, $sformatf("FIFO entries read: %0d", fifo_pops));
    check(fifo_drops > 50, $sformatf("FIFO writes dropped: %0d", fifo_drops));
    check(fifo_gaps > 10, $sformatf("FIFO entries read with the gap flag: %0d", fifo_gaps));
    check(dump_forwarded > 1000, $sformatf("dumps forwarded: %0d", dump_forwarded));
    check(lane_commits > 100, $sformatf("lane commits taken: %0d", lane_commits));
    check(lane_replaced > 10, $sformatf("lane commits replacing an armed one: %0d", lane_replaced));
    check(lane_flips > 50, $sformatf("lane bank flips: %0d", lane_flips));
    check(lane_dumps > 50, $sformatf("lane dumps: %0d", lane_dumps));
    $display("records %0d, FIFO reads %0d drops %0d gaps %0d, dumps %0d, commits %0d",
             arb_delivered, fifo_pops, fifo_drops, fifo_gaps, dump_forwarded, lane_commits);
    $display("replaced %0d, flips %0d, lane dumps %0d", lane_replaced, lane_flips, lane_dumps);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
