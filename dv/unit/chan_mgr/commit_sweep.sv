`timescale 1ns / 1ps

// Host interface, channel manager and one real lane. Two COMMIT writes to one tracking channel
// have their handshakes swept across two rounds around the channel's pass on a code epoch, and
// every dump of the channel is compared with the commit rule of the specification, computed here
// from the handshake and response cycles seen on the AXI4-Lite port.
module commit_sweep
  import csh_pkg::*;
(
    input  logic        clk,
    input  bit          start,
    output bit          done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int unsigned Chan = 9;
  localparam int unsigned SamplesPerChip = 8;
  localparam logic [31:0] CodeFreq = 32'h2000_0000;
  // periods of 256, 264 and 272 samples, just above the shortest a commit accepts
  localparam int unsigned Lengths[3] = '{32, 33, 34};
  localparam int FirstOffset = -36;
  localparam int Positions = 28;
  localparam int unsigned RowWords = ($bits(chan_cfg_t) + 31) / 32;
  localparam logic [19:0] CommitAddr = WIN_CHAN;

  logic rst_n;

  // time base, one round every 14 cycles
  round_t round;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round <= '{index: '0, slot: '0, start: 1'b1, meas_epoch: 1'b0};
    end else begin
      round.slot  <= round.slot == slot_t'(SLOTS - 1) ? '0 : round.slot + 1'b1;
      round.start <= round.slot == slot_t'(SLOTS - 1);
      if (round.slot == slot_t'(SLOTS - 1)) round.index <= round.index + 1'b1;
    end
  end

  sample3_t [0:0] samples;
  assign samples[0] = '{valid: 1'b1, blanked: 1'b0, i: 3'd2, q: 3'd5};

  // AXI4-Lite master
  logic                  awvalid;
  logic                  awready;
  logic [REG_ADDR_W-1:0] awaddr;
  logic                  wvalid;
  logic                  wready;
  logic [REG_DATA_W-1:0] wdata;
  logic                  bvalid;
  logic [           1:0] bresp;
  logic                  arready;
  logic                  rvalid;
  logic [REG_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic [IRQ_GROUPS-1:0] irq;

  reg_req_t [REG_TARGETS-1:0] reg_req;
  reg_rsp_t [REG_TARGETS-1:0] reg_rsp;
  reg_rsp_t                   chan_rsp;
  reg_rsp_t                   ram_rsp;

  always_comb begin
    reg_rsp = '0;
    reg_rsp[TgtChan] = chan_rsp;
    reg_rsp[TgtCodeRam] = ram_rsp;
  end

  csh_host_if #(
    .NumBands (1),
    .NumLanes (1)
  ) u_host (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .s_axil_awvalid_i (awvalid),
    .s_axil_awready_o (awready),
    .s_axil_awaddr_i  (awaddr),
    .s_axil_awprot_i  (3'b000),
    .s_axil_wvalid_i  (wvalid),
    .s_axil_wready_o  (wready),
    .s_axil_wdata_i   (wdata),
    .s_axil_wstrb_i   (4'hF),
    .s_axil_bvalid_o  (bvalid),
    .s_axil_bready_i  (1'b1),
    .s_axil_bresp_o   (bresp),
    .s_axil_arvalid_i (1'b0),
    .s_axil_arready_o (arready),
    .s_axil_araddr_i  ('0),
    .s_axil_arprot_i  (3'b000),
    .s_axil_rvalid_o  (rvalid),
    .s_axil_rready_i  (1'b1),
    .s_axil_rdata_o   (rdata),
    .s_axil_rresp_o   (rresp),
    .reg_req_o        (reg_req),
    .reg_rsp_i        (reg_rsp),
    .irq_src_i        ('0),
    .irq_o            (irq)
  );

  logic         [0:0]            commit_valid;
  commit_req_t                   commit;
  logic                          commit_ready;
  slot_status_t [0:0][SLOTS-1:0] slot_status;
  lane_event_t  [0:0]            lane_event;
  logic                          upd_valid;
  update_t                       upd;
  logic                          dump_valid;
  dump_t                         dump;
  meas_entry_t                   meas_rd_data;
  logic                          unused_irq;
  logic                          handoff_ready;
  handoff_status_e               handoff_status;

  csh_chan_mgr #(
    .NumLanes (1)
  ) u_mgr (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .round_i             (round),
    .reg_req_i           (reg_req[TgtChan]),
    .reg_rsp_o           (chan_rsp),
    .commit_valid_o      (commit_valid),
    .commit_o            (commit),
    .commit_ready_i      (commit_ready),
    .slot_status_i       (slot_status),
    .lane_event_i        (lane_event),
    .upd_valid_o         (upd_valid),
    .upd_o               (upd),
    .upd_ready_i         (1'b1),
    .irq_commit_error_o  (),
    .irq_loop_late_o     (),
    .irq_dump_overflow_o (),
    .handoff_valid_i     (1'b0),
    .handoff_i           ('0),
    .handoff_ready_o     (handoff_ready),
    .handoff_status_o    (handoff_status)
  );

  csh_corr_lane #(
    .LaneIndex (0),
    .NumBands  (1)
  ) u_lane (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .round_i        (round),
    .samples_i      (samples),
    .commit_valid_i (commit_valid[0]),
    .commit_i       (commit),
    .commit_ready_o (commit_ready),
    .slot_status_o  (slot_status[0]),
    .event_o        (lane_event[0]),
    .upd_valid_i    (upd_valid),
    .upd_i          (upd),
    .dump_valid_o   (dump_valid),
    .dump_o         (dump),
    .dump_ready_i   (1'b1),
    .meas_hold_i    (1'b0),
    .meas_rd_en_i   (1'b0),
    .meas_rd_slot_i ('0),
    .meas_rd_data_o (meas_rd_data),
    .code_ram_req_i (reg_req[TgtCodeRam]),
    .code_ram_rsp_o (ram_rsp)
  );

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("commit sweep: %s", what);
    end
  endfunction

  // cycle count and port monitor; cycle k is the one that ends at the k-th edge after reset
  longint cyc;
  longint origin;
  longint aw_hs[$];
  longint w_hs[$];
  longint b_hs[$];
  logic [1:0] b_resp[$];

  typedef struct {
    longint index;
    int     gen;
    int     samples;
    bit     first;
    bit     truncated;
  } dump_seen_t;

  dump_seen_t dumps[$];

  // cycles of the lane's event pulses
  longint late_start_at[$];
  longint discarded_at[$];
  longint refused_at[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cyc = 0;
    end else begin
      if (round.index == '0 && round.slot == '0) origin = cyc;
      if (awvalid && awready) aw_hs.push_back(cyc);
      if (wvalid && wready) w_hs.push_back(cyc);
      if (bvalid) begin
        b_hs.push_back(cyc);
        b_resp.push_back(bresp);
      end
      if (lane_event[0].late_start) late_start_at.push_back(cyc);
      if (lane_event[0].discarded) discarded_at.push_back(cyc);
      if (lane_event[0].refused) refused_at.push_back(cyc);
      if (dump_valid) begin
        check(int'(dump.chan) == Chan, $sformatf("dump of channel %0d", dump.chan));
        dumps.push_back('{index: longint'(dump.index), gen: int'(dump.gen),
                          samples: int'(dump.samples), first: dump.flags.first,
                          truncated: dump.flags.truncated});
      end
      cyc++;
    end
  end

  function automatic longint cycle_of(longint r, int unsigned slot);
    return origin + r * SLOTS + longint'(slot);
  endfunction

  function automatic int unsigned slot_at(longint t);
    return int'((t - origin) % SLOTS);
  endfunction

  // write presented from cycle at (or at once when that has passed), held until taken
  task automatic present_write(logic [19:0] addr, logic [31:0] data, longint at);
    while (cyc < at) @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = data;
    fork
      begin
        do @(posedge clk); while (!awready);
        #0.1 awvalid = 1'b0;
      end
      begin
        do @(posedge clk); while (!wready);
        #0.1 wvalid = 1'b0;
      end
    join
  endtask

  // handshake and response cycles of the last write
  task automatic finish_write(output longint hs, output longint resp, output logic [1:0] code);
    wait (b_hs.size() != 0);
    hs = aw_hs.pop_front();
    if (w_hs[0] > hs) hs = w_hs[0];
    void'(w_hs.pop_front());
    resp = b_hs.pop_front();
    code = b_resp.pop_front();
  endtask

  logic [RowWords*32-1:0] row_written;
  longint                 last_resp;

  // words of the row that differ from the shadow row, presented one after the other
  task automatic present_row(chan_cfg_t row, output int count);
    logic [RowWords*32-1:0] padded;
    padded = (RowWords * 32)'(row);
    count = 0;
    for (int w = 0; w < RowWords; w++) begin
      if (padded[32*w+:32] != row_written[32*w+:32]) begin
        present_write(WIN_SHADOW + 20'(Chan * 256 + 4 * w), padded[32*w+:32], cyc);
        count++;
      end
    end
    row_written = padded;
  endtask

  task automatic finish_rows(int count);
    longint hs;
    logic [1:0] code;
    for (int k = 0; k < count; k++) begin
      finish_write(hs, last_resp, code);
      check(code == 2'b00, $sformatf("shadow write answered %0d", code));
    end
  endtask

  task automatic write_row(chan_cfg_t row);
    int count;
    @(negedge clk);
    present_row(row, count);
    finish_rows(count);
  endtask

  // reference model of the channel, following the commit rule
  typedef struct {
    longint seen;
    int     len;
  } ref_commit_t;

  ref_commit_t armed[$];
  int          ref_gen;
  int          ref_len;
  longint      ref_epoch;
  longint      ref_prev_epoch;
  longint      ref_round;

  // the slave launches a write the cycle after its handshake, or after the response before it
  function automatic longint launch_cycle(longint hs, longint busy_until);
    return hs + 1 > busy_until + 1 ? hs + 1 : busy_until + 1;
  endfunction

  function automatic longint take_after_launch(longint launch, int unsigned chan);
    longint t;
    t = launch + 4;
    while (((slot_at(t) + SLOTS - chan) % SLOTS) < 12) t++;
    return t;
  endfunction

  function automatic longint take_cycle(longint hs, longint busy_until);
    return take_after_launch(launch_cycle(hs, busy_until), Chan);
  endfunction

  // head cycle of the first pass of a slot later than cycle t
  function automatic longint head_after(longint t, int unsigned slot);
    longint h;
    h = t + 1;
    while (slot_at(h) != slot) h++;
    return h;
  endfunction

  // round of the first pass of the channel whose head cycle is later than cycle t
  function automatic longint seen_round(longint t);
    longint r;
    r = (t - origin) / SLOTS;
    if (cycle_of(r, Chan) <= t) r++;
    return r;
  endfunction

  // passes of rounds up to last, each expecting the dump of the epoch it ends
  task automatic run_reference(longint last, ref dump_seen_t expected[$]);
    while (ref_round <= last) begin
      if (ref_round + 1 == ref_epoch) begin
        bit apply;
        int len;
        apply = 1'b0;
        while (armed.size() != 0 && armed[0].seen <= ref_round) begin
          apply = 1'b1;
          len = armed[0].len;
          void'(armed.pop_front());
        end
        expected.push_back('{index: ref_epoch, gen: ref_gen,
                             samples: int'(ref_epoch - ref_prev_epoch), first: 1'b0,
                             truncated: 1'b0});
        if (apply) begin
          ref_gen = (ref_gen + 1) % 256;
          ref_len = len;
        end
        ref_prev_epoch = ref_epoch;
        ref_epoch = ref_epoch + longint'(ref_len * SamplesPerChip);
      end
      ref_round++;
    end
  endtask

  function automatic chan_cfg_t row_of(int len, longint start_index);
    chan_cfg_t row;
    row = '0;
    row.code.len_m1 = CHIP_W'(len - 1);
    row.code_freq = CodeFreq;
    row.start_index = index_t'(start_index);
    row.load_freq = 1'b1;
    return row;
  endfunction

  int trials;
  int replaced;
  int separate;
  int at_epoch;
  int straddled;

  // commit of row A, then (when rewrite is set) row B written to the shadow, then a commit
  task automatic trial(int first_offset, int second_offset, int len_a, int len_b, bit rewrite,
                       bit later);
    longint epoch;
    longint head;
    longint hs[2];
    longint resp[2];
    logic [1:0] code[2];
    longint take[2];
    int between;
    int len;
    dump_seen_t expected[$];
    int gen_before;
    chan_cfg_t row;

    // Row A, then the next epoch with room before it. The rows keep load_freq, because a commit
    // without it is refused for codes this short, and it reloads the word the channel runs at.
    row = row_of(len_a, 0);
    write_row(row);
    epoch = ref_epoch;
    while (cycle_of(epoch, Chan) + first_offset < cyc + 4) begin
      epoch = epoch + longint'(ref_len * SamplesPerChip);
    end
    head = cycle_of(epoch, Chan);
    gen_before = ref_gen;

    present_write(CommitAddr, 32'(Chan), head + first_offset);
    between = 0;
    if (rewrite) begin
      row.code.len_m1 = CHIP_W'(len_b - 1);
      present_row(row, between);
    end
    if (later) begin
      // the second handshake is placed around the pass of the following epoch
      finish_write(hs[0], resp[0], code[0]);
      take[0] = take_cycle(hs[0], last_resp);
      last_resp = resp[0];
      finish_rows(between);
      len = seen_round(take[0]) < epoch ? len_a : ref_len;
      head = cycle_of(epoch + longint'(len * SamplesPerChip), Chan);
      epoch = (head - origin) / SLOTS;
      present_write(CommitAddr, 32'(Chan), head + second_offset);
    end else begin
      present_write(CommitAddr, 32'(Chan), head + second_offset);
      finish_write(hs[0], resp[0], code[0]);
      take[0] = take_cycle(hs[0], last_resp);
      last_resp = resp[0];
      finish_rows(between);
    end
    finish_write(hs[1], resp[1], code[1]);
    take[1] = take_cycle(hs[1], last_resp);
    last_resp = resp[1];
    check(code[0] == 2'b00 && code[1] == 2'b00, "COMMIT answered with an error");
    armed.push_back('{seen: seen_round(take[0]), len: len_a});
    armed.push_back('{seen: seen_round(take[1]), len: rewrite ? len_b : len_a});

    // both have applied two of the longest periods after the second is seen, and every dump of
    // the span is compared
    while ((cyc - origin) / SLOTS < seen_round(take[1]) + 2 * Lengths[2] * SamplesPerChip + 4) begin
      @(negedge clk);
    end
    run_reference((cyc - origin) / SLOTS - 2, expected);
    repeat (SLOTS) @(negedge clk);
    check(armed.size() == 0, "reference still armed after the trial");
    foreach (expected[k]) begin
      dump_seen_t got;
      if (dumps.size() == 0) begin
        check(1'b0, $sformatf("handshakes %0d, %0d: no dump for epoch %0d", hs[0] - head,
                              hs[1] - head, expected[k].index));
        continue;
      end
      got = dumps.pop_front();
      check(got.index == expected[k].index && got.gen == expected[k].gen
            && got.samples == expected[k].samples && !got.truncated && !got.first,
            {$sformatf("handshakes %0d, %0d (takes %0d, %0d) from the pass of epoch %0d: ",
                       hs[0] - head, hs[1] - head, take[0] - head, take[1] - head, epoch),
             $sformatf("dump %p, expected %p", got, expected[k])});
    end
    trials++;
    if (ref_gen == (gen_before + 1) % 256) replaced++;
    else separate++;
    if (seen_round(take[0]) < epoch && seen_round(take[1]) >= epoch) straddled++;
    if (seen_round(take[1]) == epoch - 1) at_epoch++;
  endtask

  // Events that the channel manager counts, reported by the lane 12 cycles after the head cycle
  // of their pass. Channels 3 and 4 share the lane with the swept channel. Their rows hold a code
  // of one chip at a code word of 0, with load_freq set on channel 3 so that a commit accepts it.
  localparam int unsigned LateChan = 3;
  localparam int unsigned IdleChan = 4;

  task automatic write_at_once(logic [19:0] addr, logic [31:0] data, output longint launch);
    longint hs;
    longint resp;
    logic [1:0] code;
    present_write(addr, data, cyc);
    finish_write(hs, resp, code);
    check(code == 2'b00, $sformatf("write of %05h answered %0d", addr, code));
    launch = launch_cycle(hs, last_resp);
    last_resp = resp;
  endtask

  task automatic lane_events();
    longint launch;
    longint serve;
    longint start_head;
    longint refuse_head;
    longint discard_head;

    // load_freq (bit 31 of word 4), then a commit whose start index of 0 has passed, so the pass
    // that starts the channel reports late_start
    write_at_once(WIN_SHADOW + 20'(LateChan * 256 + 4 * 4), 32'h8000_0000, launch);
    write_at_once(CommitAddr, 32'(LateChan), launch);
    start_head = head_after(take_after_launch(launch, LateChan), LateChan);

    // A positive code slew at a code word of 0 and one chip is refused where it applies, at the
    // pass of the serving cycle's round index plus 2, in pre-roll. The channel manager serves a
    // write in the cycle after its launch and offers the record from the second cycle after that,
    // when the lane takes it here.
    write_at_once(WIN_CHAN + 20'h800 + 20'(8 * LateChan), 32'd1, launch);
    serve = launch + 1;
    refuse_head = cycle_of((serve - origin) / SLOTS + 2, LateChan);

    // a slew for an idle channel is discarded by the first pass after the lane took it
    write_at_once(WIN_CHAN + 20'h800 + 20'(8 * IdleChan), 32'd1, launch);
    serve = launch + 1;
    discard_head = head_after(serve + 2, IdleChan);

    while (cyc < refuse_head + 2 * SLOTS || cyc < discard_head + 2 * SLOTS) @(negedge clk);
    check(late_start_at.size() == 1 && late_start_at[0] == start_head + 12, $sformatf(
          "late_start pulses at %p, expected only %0d", late_start_at, start_head + 12));
    check(refused_at.size() == 1 && refused_at[0] == refuse_head + 12, $sformatf(
          "refused pulses at %p, expected only %0d", refused_at, refuse_head + 12));
    check(discarded_at.size() == 1 && discarded_at[0] == discard_head + 12, $sformatf(
          "discarded pulses at %p, expected only %0d", discarded_at, discard_head + 12));
  endtask

  initial begin
    logic [31:0] unused_read;
    passed = 0;
    failed = 0;
    done = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    awaddr = '0;
    wdata = '0;
    rst_n = 1'b0;
    cyc = 0;
    origin = 0;
    trials = 0;
    replaced = 0;
    separate = 0;
    at_epoch = 0;
    straddled = 0;
    row_written = '0;
    last_resp = 0;
    wait (start);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // start the channel at a known round, so every epoch is known
    ref_len = Lengths[0];
    write_row(row_of(ref_len, 200));
    present_write(CommitAddr, 32'(Chan), cyc);
    begin
      longint hs;
      longint resp;
      logic [1:0] code;
      finish_write(hs, resp, code);
      last_resp = resp;
      check(code == 2'b00, "start commit refused");
    end
    ref_gen = 1;
    ref_prev_epoch = 200 + ref_len * SamplesPerChip;
    ref_epoch = ref_prev_epoch + ref_len * SamplesPerChip;
    ref_round = ref_prev_epoch;
    while ((cyc - origin) / SLOTS < ref_epoch + 4) @(negedge clk);
    check(dumps.size() == 1 && dumps[0].first && dumps[0].index == ref_epoch && dumps[0].gen == 1,
          "first dump after the start");
    void'(dumps.pop_front());
    ref_prev_epoch = ref_epoch;
    ref_epoch = ref_epoch + ref_len * SamplesPerChip;
    ref_round = ref_prev_epoch;

    // Both commits of one row, or row B written between them, with the second handshake around
    // the same pass. Then row B between them with the second handshake around the pass of the
    // following epoch, at every other cycle, because the later handshake no longer depends on
    // the first answer.
    for (int later = 0; later < 2; later++) begin
      for (int rewrite = later; rewrite < 2; rewrite++) begin
        for (int first = 0; first < Positions; first++) begin
          for (int second = later ? first % 2 : first + 1; second < Positions;
               second += later ? 2 : 1) begin
            int now;
            now = 0;
            while (Lengths[now] != ref_len) now++;
            trial(FirstOffset + first, FirstOffset + second, Lengths[(now + 1) % 3],
                  Lengths[(now + 2) % 3], rewrite[0], later[0]);
          end
        end
      end
    end
    $display("commit sweep: %0d trials, %0d replaced, %0d applied one after the other,", trials,
             replaced, separate);
    $display("commit sweep: %0d second commits seen by the pass that ends the period,", at_epoch);
    $display("commit sweep: %0d with the first applied before the second was seen", straddled);
    check(replaced > 0 && separate > 0 && at_epoch > 0 && straddled > 0,
          "the sweep missed a kind of outcome");
    lane_events();
    unused_read = {rdata[31:4], rresp, rvalid, arready, irq, handoff_ready, handoff_status,
                   meas_rd_data.gen[3:0]};
    done = 1'b1;
  end

endmodule
