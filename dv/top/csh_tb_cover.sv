module csh_tb_cover
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input round_t          round_i,
    input logic            mux_slot_i,
    input logic            last_slot_i,
    input logic            held_pulse_i,
    input logic            swap_flip_i,
    input pass_t     [1:0] wb_i,
    input logic            handoff_done_i,
    input handoff_status_e handoff_status_i,
    input logic            handoff_boc_i,
    input logic            search_boc_i
);

  localparam int unsigned History = 64;
  localparam int unsigned Near = 8;
  localparam int unsigned Margin = 2;
  localparam logic [BAND_W-1:0] MitigatedBand = BAND_W'(1);

  // pulse flag of the sample that band B delivers in each round, through the unit's output stages
  logic                 flag_mux_q;
  logic                 flag_out_q;
  logic [History-1:0]   flags_q;
  index_t               flags_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_mux_q    <= 1'b0;
      flag_out_q    <= 1'b0;
      flags_q       <= '0;
      flags_index_q <= '0;
    end else begin
      if (mux_slot_i) begin
        flag_mux_q <= held_pulse_i;
      end
      if (last_slot_i) begin
        flag_out_q <= flag_mux_q;
      end
      if (round_i.start) begin
        flags_q       <= {flags_q[History-2:0], flag_out_q};
        flags_index_q <= round_i.index;
      end
    end
  end

  // swap sample i = p + 2, flipped in round p + 1
  index_t swap_sample_q;
  logic   swap_seen_q;
  index_t epoch_q;
  logic   epoch_seen_q;
  logic   [1:0] epoch_near;
  index_t [1:0] epoch_index;

  function automatic logic near(index_t a, index_t b);
    index_t diff;
    diff = a - b;
    return diff <= index_t'(Near) || -diff <= index_t'(Near);
  endfunction

  for (genvar l = 0; l < 2; l++) begin : g_lane
    assign epoch_index[l] = wb_i[l].index;
    assign epoch_near[l] = wb_i[l].valid && wb_i[l].running && wb_i[l].nco.wrap
        && wb_i[l].active_band == MitigatedBand && swap_seen_q && near(wb_i[l].index, swap_sample_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_sample_q <= '0;
      swap_seen_q   <= 1'b0;
      epoch_q       <= '0;
      epoch_seen_q  <= 1'b0;
    end else begin
      if (swap_flip_i) begin
        swap_sample_q <= round_i.index + index_t'(1);
        swap_seen_q   <= 1'b1;
        epoch_seen_q  <= 1'b0;
      end else if (epoch_near[0]) begin
        epoch_q      <= epoch_index[0];
        epoch_seen_q <= 1'b1;
      end else if (epoch_near[1]) begin
        epoch_q      <= epoch_index[1];
        epoch_seen_q <= 1'b1;
      end
    end
  end

  // every sample from before the earlier of the two to after the later one flagged
  index_t first;
  index_t last;
  logic   all_flagged;
  logic   straddle;

  always_comb begin
    index_t age;
    first = (epoch_q - swap_sample_q) >> (INDEX_W - 1) != '0 ? epoch_q : swap_sample_q;
    last = first == epoch_q ? swap_sample_q : epoch_q;
    first = first - index_t'(Margin);
    last = last + index_t'(Margin);
    all_flagged = 1'b1;
    for (int unsigned k = 0; k < History; k++) begin
      age = flags_index_q - index_t'(k);
      if ((age - first) >> (INDEX_W - 1) == '0 && (last - age) >> (INDEX_W - 1) == '0 && !flags_q[k]) begin
        all_flagged = 1'b0;
      end
    end
    straddle = swap_seen_q && epoch_seen_q && flags_index_q == last + index_t'(1) && all_flagged;
  end

  // hits of each cover point
  int unsigned pulse_straddles_epoch_at_swap_hits = 0;
  int unsigned handoff_onto_boc_side_peak_hits = 0;

  PulseStraddlesEpochAtSwap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) straddle)
      pulse_straddles_epoch_at_swap_hits++;

  // a BPSK search peaks half a chip off a BOC(1,1) signal, and the handoff starts the BOC replica there
  HandoffOntoBocSidePeak :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      handoff_done_i && handoff_status_i == HandoffStarted && handoff_boc_i && !search_boc_i)
      handoff_onto_boc_side_peak_hits++;

  final begin
    $display("cover: csh_tb_cover.PulseStraddlesEpochAtSwap %0d %m", pulse_straddles_epoch_at_swap_hits);
    $display("cover: csh_tb_cover.HandoffOntoBocSidePeak %0d %m", handoff_onto_boc_side_peak_hits);
  end

endmodule

bind csh_gnss csh_tb_cover u_tb_cover (
    .clk_i           (clk_i),
    .rst_ni          (core_rst_n),
    .round_i         (round),
    .mux_slot_i      (round.slot == g_band[1].g_mit.u_mitigation.MuxSlot),
    .last_slot_i     (round.slot == g_band[1].g_mit.u_mitigation.LastSlot),
    .held_pulse_i    (g_band[1].g_mit.u_mitigation.held.valid && g_band[1].g_mit.u_mitigation.held.pulse),
    .swap_flip_i     (g_band[1].g_mit.u_mitigation.u_regs.flip),
    .wb_i            ({g_lane[1].u_corr_lane.pipe_q[csh_corr_lane_pkg::LANE_WB],
                       g_lane[0].u_corr_lane.pipe_q[csh_corr_lane_pkg::LANE_WB]}),
    .handoff_done_i  (handoff_valid && handoff_ready),
    .handoff_status_i(handoff_status),
    .handoff_boc_i   (commit.cfg.code.boc),
    .search_boc_i    (u_acq.cfg_q.boc)
);
