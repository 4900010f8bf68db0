`timescale 1ns / 1ps

// Host interface, channel manager and one real lane. A disable now of channel 9 in each state is
// followed by a handoff to the same channel offered 2 to 30 cycles after the disable now's
// handshake, with that handshake swept over two rounds. The answer is computed from the status
// the channel shows in the cycle the handoff is checked, and the lane must agree with it: a
// started handoff starts the channel, a busy one leaves it idle with its generation.
module handoff_disable
  import csh_pkg::*;
(
    input  logic        clk,
    output bit          done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int unsigned Chan = 9;
  localparam int unsigned Len = 32;
  localparam int unsigned SamplesPerChip = 8;
  localparam logic [31:0] CodeFreq = 32'h2000_0000;
  localparam int unsigned RowWords = ($bits(chan_cfg_t) + 31) / 32;
  localparam int unsigned CommitDisableNow = 32'h100;
  // a pass writes the channel's state and pending flag back LANE_WB cycles after its head
  localparam int unsigned StatusDelay = 12;
  localparam int FirstOffset = -28;
  localparam int Positions = 28;
  localparam int FirstDelay = 2;
  localparam int LastDelay = 30;

  logic rst_n;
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
  assign samples[0] = '{valid: 1'b1, blanked: 1'b0, i: 3'd3, q: 3'd6};

  logic                  awvalid;
  logic                  awready;
  logic [REG_ADDR_W-1:0] awaddr;
  logic                  wvalid;
  logic                  wready;
  logic [REG_DATA_W-1:0] wdata;
  logic                  bvalid;
  logic [           1:0] bresp;
  logic                  arvalid;
  logic                  arready;
  logic [REG_ADDR_W-1:0] araddr;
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
    .s_axil_arvalid_i (arvalid),
    .s_axil_arready_o (arready),
    .s_axil_araddr_i  (araddr),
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
  logic                          ho_valid;
  handoff_req_t                  ho;
  logic                          ho_ready;
  handoff_status_e               ho_status;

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
    .handoff_valid_i     (ho_valid),
    .handoff_i           (ho),
    .handoff_ready_o     (ho_ready),
    .handoff_status_o    (ho_status)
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
      $error("handoff after disable now: %s", what);
    end
  endfunction

  // cycle count and port monitor
  longint cyc;
  longint origin;
  longint aw_hs[$];
  longint w_hs[$];
  longint b_hs[$];
  logic [1:0] b_resp[$];
  longint ho_rise;
  longint ho_answer;
  handoff_status_e ho_result;
  int dumps_gen[$];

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
      if (ho_valid && ho_ready) begin
        ho_answer = cyc;
        ho_result = ho_status;
      end
      if (dump_valid) dumps_gen.push_back(int'(dump.gen));
      cyc++;
    end
  end

  function automatic longint cycle_of(longint r, int unsigned slot);
    return origin + r * SLOTS + longint'(slot);
  endfunction

  function automatic int unsigned slot_at(longint t);
    return int'((t - origin) % SLOTS);
  endfunction

  function automatic longint round_now();
    return (cyc - origin) / SLOTS;
  endfunction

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

  task automatic finish_write(output longint hs, output longint resp, output logic [1:0] code);
    wait (b_hs.size() != 0);
    hs = aw_hs.pop_front();
    if (w_hs[0] > hs) hs = w_hs[0];
    void'(w_hs.pop_front());
    resp = b_hs.pop_front();
    code = b_resp.pop_front();
  endtask

  longint last_resp;

  task automatic write_now(logic [19:0] addr, logic [31:0] data);
    longint hs;
    logic [1:0] code;
    @(negedge clk);
    present_write(addr, data, cyc);
    finish_write(hs, last_resp, code);
    check(code == 2'b00, $sformatf("write %05h answered %0d", addr, code));
  endtask

  task automatic read_status(output logic [31:0] value);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = WIN_CHAN + 20'h400 + 20'(4 * Chan);
    do @(posedge clk); while (!arready);
    #0.1 arvalid = 1'b0;
    do @(posedge clk); while (!rvalid);
    value = rdata;
    check(rresp == 2'b00, "CHAN_STATUS read refused");
  endtask

  logic [RowWords*32-1:0] row_written;

  task automatic write_row(chan_cfg_t row);
    logic [RowWords*32-1:0] padded;
    padded = (RowWords * 32)'(row);
    for (int w = 0; w < RowWords; w++) begin
      if (padded[32*w+:32] != row_written[32*w+:32]) begin
        write_now(WIN_SHADOW + 20'(Chan * 256 + 4 * w), padded[32*w+:32]);
      end
    end
    row_written = padded;
  endtask

  function automatic chan_cfg_t row_of(longint start_index);
    chan_cfg_t row;
    row = '0;
    row.code.len_m1 = CHIP_W'(Len - 1);
    row.code_freq = CodeFreq;
    row.start_index = index_t'(start_index);
    row.load_freq = 1'b1;
    return row;
  endfunction

  // the channel brought to a state: 0 idle, 1 armed for a start far ahead, 3 tracking
  task automatic prepare(int state);
    logic [31:0] status;
    read_status(status);
    if (status[1:0] != 2'(ChIdle)) begin
      write_now(WIN_CHAN, CommitDisableNow | Chan);
      repeat (2 * SLOTS) @(negedge clk);
    end
    if (state == 1) begin
      write_row(row_of(round_now() + 5000));
      write_now(WIN_CHAN, Chan);
    end else if (state == 3) begin
      write_row(row_of(round_now() + 30));
      write_now(WIN_CHAN, Chan);
      do begin
        repeat (SLOTS) @(negedge clk);
        read_status(status);
      end while (status[1:0] != 2'(ChTracking));
    end
    read_status(status);
    check(status[1:0] == 2'(state), $sformatf("channel prepared in state %0d, reads %0d", state,
                                              status[1:0]));
  endtask

  function automatic longint take_cycle(longint hs, longint busy_until);
    longint launch;
    longint t;
    launch = hs + 1 > busy_until + 1 ? hs + 1 : busy_until + 1;
    t = launch + 4;
    while (((slot_at(t) + SLOTS - Chan) % SLOTS) < 12) t++;
    return t;
  endfunction

  function automatic longint next_head(longint t);
    longint r;
    r = (t - origin) / SLOTS;
    if (cycle_of(r, Chan) <= t) r++;
    return cycle_of(r, Chan);
  endfunction

  int outcomes[4][2];

  task automatic trial(int state, int offset, int delay);
    logic [31:0] status;
    longint target;
    longint hs;
    longint resp;
    logic [1:0] code;
    longint take;
    longint changed;
    longint check_cycle;
    bit expect_start;
    int gen_before;
    longint start_index;
    int dumps_before;
    string what;

    prepare(state);
    read_status(status);
    gen_before = int'(status[15:8]);

    // disable now at a swept cycle, then a handoff offered delay cycles after its handshake
    target = cycle_of(round_now() + 4, Chan) + offset;
    start_index = round_now() + 60;
    @(negedge clk);
    present_write(WIN_CHAN, CommitDisableNow | Chan, target);
    hs = aw_hs[$] > w_hs[$] ? aw_hs[$] : w_hs[$];
    while (cyc < hs + delay) @(negedge clk);
    ho_valid = 1'b1;
    ho = '{chan: chan_t'(Chan), start_index: index_t'(start_index), start_chip: '0,
           start_frac: '0, carr_freq: 32'h0123_4567, code_freq: CodeFreq};
    ho_rise = cyc;
    finish_write(hs, resp, code);
    check(code == 2'b00, "disable now refused");
    take = take_cycle(hs, last_resp);
    last_resp = resp;
    do @(posedge clk); while (!ho_ready);
    #0.1 ho_valid = 1'b0;

    // the handoff is checked in the second cycle after the sequencer takes it, which is the
    // first cycle after the disable now is taken, or the cycle of its valid if later
    check_cycle = (ho_rise > take + 1 ? ho_rise : take + 1) + 2;
    changed = next_head(take) + StatusDelay;
    expect_start = state == 0 || check_cycle >= changed;
    what = {$sformatf("state %0d, disable now %0d cycles from the pass, ", state,
                      hs - next_head(take)),
            $sformatf("handoff %0d cycles after it (check %0d cycles after the status change)",
                      delay, check_cycle - changed)};
    check(ho_result == (expect_start ? HandoffStarted : HandoffBusy),
          $sformatf("%s: answered %s", what, ho_result.name()));
    outcomes[state][ho_result == HandoffStarted]++;

    // the lane must agree with the answer
    dumps_before = dumps_gen.size();
    while (round_now() < start_index + 2 * Len * SamplesPerChip + 4) @(negedge clk);
    read_status(status);
    if (ho_result == HandoffStarted) begin
      check(status[1:0] == 2'(ChTracking) && int'(status[15:8]) == (gen_before + 1) % 256,
            $sformatf("%s: started, but the channel reads state %0d generation %0d (was %0d)",
                      what, status[1:0], status[15:8], gen_before));
    end else begin
      check(status[1:0] == 2'(ChIdle) && int'(status[15:8]) == gen_before && !status[16],
            $sformatf("%s: busy, but the channel reads state %0d generation %0d (was %0d)", what,
                      status[1:0], status[15:8], gen_before));
    end
  endtask

  initial begin
    logic [31:0] unused_read;
    passed = 0;
    failed = 0;
    done = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    ho_valid = 1'b0;
    ho = '0;
    rst_n = 1'b0;
    cyc = 0;
    origin = 0;
    last_resp = 0;
    row_written = '0;
    outcomes = '{default: 0};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    write_row(row_of(0));

    for (int state = 0; state < 4; state++) begin
      if (state == 2) continue;
      for (int offset = 0; offset < Positions; offset += 3) begin
        for (int delay = FirstDelay; delay <= LastDelay; delay += 2) begin
          trial(state, FirstOffset + offset, delay);
        end
      end
    end
    $display("handoff after disable now: idle %0d started %0d busy, armed %0d started %0d busy,",
             outcomes[0][1], outcomes[0][0], outcomes[1][1], outcomes[1][0]);
    $display("handoff after disable now: tracking %0d started %0d busy", outcomes[3][1],
             outcomes[3][0]);
    check(outcomes[0][0] == 0 && outcomes[1][0] > 0 && outcomes[1][1] > 0 && outcomes[3][0] > 0
          && outcomes[3][1] > 0, "the sweep missed an outcome");
    unused_read = {rdata[31:4], rresp[0], irq, meas_rd_data.gen[3:0], 16'(dumps_gen.size())};
    done = 1'b1;
  end

endmodule
