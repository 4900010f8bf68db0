`include "csh_assert.svh"

module csh_band_stats
  import csh_band_if_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  load_i,
    input  iq_t                   sample_i,
    input  logic                  sample_valid_i,
    input  logic [  WINDOW_W-1:0] window_m1_i,
    input  logic                  restart_i,
    input  logic                  snapshot_i,
    output logic [          31:0] seq_o,
    output logic [ MAG_SUM_W-1:0] mag_o,
    output logic [ POW_SUM_W-1:0] pow_o,
    output logic [FULL_SUM_W-1:0] full_o
);

  localparam int unsigned PowerW = 17;
  localparam int unsigned PowHighW = POW_SUM_W - PowerW;

  function automatic logic full_scale(logic [7:0] x);
    return x == 8'h80 || x == 8'h7F;
  endfunction

  // magnitudes and squares of the round's sample
  logic [       8:0] mag_q;
  logic [      15:0] square_i_q;
  logic [      15:0] square_q_q;
  logic              full_q;
  logic              stat_valid_b_q;
  logic [PowerW-1:0] power_q;
  logic              stat_valid_c_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_q          <= '0;
      square_i_q     <= '0;
      square_q_q     <= '0;
      full_q         <= 1'b0;
      stat_valid_b_q <= 1'b0;
      power_q        <= '0;
      stat_valid_c_q <= 1'b0;
    end else begin
      stat_valid_b_q <= 1'b0;
      stat_valid_c_q <= stat_valid_b_q;
      if (load_i) begin
        mag_q          <= 9'(magnitude(sample_i.i)) + 9'(magnitude(sample_i.q));
        square_i_q     <= 16'($signed(sample_i.i) * $signed(sample_i.i));
        square_q_q     <= 16'($signed(sample_i.q) * $signed(sample_i.q));
        full_q         <= full_scale(sample_i.i) | full_scale(sample_i.q);
        stat_valid_b_q <= sample_valid_i;
      end
      if (stat_valid_b_q) begin
        power_q <= PowerW'(square_i_q) + PowerW'(square_q_q);
      end
    end
  end

  // power statistics over a window of valid samples
  logic [ MAG_SUM_W-1:0] mag_acc_q;
  logic [ POW_SUM_W-1:0] pow_acc_q;
  logic [FULL_SUM_W-1:0] full_acc_q;
  logic [  WINDOW_W-1:0] window_pos_q;
  logic [ MAG_SUM_W-1:0] mag_done_q;
  logic [ POW_SUM_W-1:0] pow_done_q;
  logic [FULL_SUM_W-1:0] full_done_q;
  logic [          31:0] stat_seq_q;
  logic [ MAG_SUM_W-1:0] mag_read_q;
  logic [ POW_SUM_W-1:0] pow_read_q;
  logic [FULL_SUM_W-1:0] full_read_q;
  logic [ MAG_SUM_W-1:0] mag_next;
  logic [ POW_SUM_W-1:0] pow_next;
  logic [FULL_SUM_W-1:0] full_next;
  logic                  window_end;

  // the magnitude is one cycle ahead of the power, so hold it for the add
  logic [           8:0] mag_c_q;
  logic                  full_c_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_c_q  <= '0;
      full_c_q <= 1'b0;
    end else if (stat_valid_b_q) begin
      mag_c_q  <= mag_q;
      full_c_q <= full_q;
    end
  end

  // the power sum adds its low bits only and takes the high bits from a copy incremented in
  // advance, which is ready because a sample comes at most once a round
  logic [PowerW:0] pow_low_sum;
  logic [PowHighW-1:0] pow_high_inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pow_high_inc_q <= PowHighW'(1);
    end else if (restart_i || window_end) begin
      pow_high_inc_q <= PowHighW'(1);
    end else begin
      pow_high_inc_q <= pow_acc_q[POW_SUM_W-1:PowerW] + PowHighW'(1);
    end
  end

  // the sequence count is incremented in advance as well, so the window end only selects it
  logic [31:0] stat_seq_inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_seq_inc_q <= 32'd1;
    end else begin
      stat_seq_inc_q <= stat_seq_q + 32'd1;
    end
  end

  assign pow_low_sum = {1'b0, pow_acc_q[PowerW-1:0]} + {1'b0, power_q};
  assign mag_next = mag_acc_q + MAG_SUM_W'(mag_c_q);
  assign pow_next = {
    pow_low_sum[PowerW] ? pow_high_inc_q : pow_acc_q[POW_SUM_W-1:PowerW], pow_low_sum[PowerW-1:0]
  };
  assign full_next = full_acc_q + FULL_SUM_W'(full_c_q);
  assign window_end = stat_valid_c_q && window_pos_q == window_m1_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_acc_q    <= '0;
      pow_acc_q    <= '0;
      full_acc_q   <= '0;
      window_pos_q <= '0;
      mag_done_q   <= '0;
      pow_done_q   <= '0;
      full_done_q  <= '0;
      stat_seq_q   <= '0;
      mag_read_q   <= '0;
      pow_read_q   <= '0;
      full_read_q  <= '0;
    end else begin
      if (restart_i) begin
        mag_acc_q    <= '0;
        pow_acc_q    <= '0;
        full_acc_q   <= '0;
        window_pos_q <= '0;
      end else if (window_end) begin
        mag_done_q   <= mag_next;
        pow_done_q   <= pow_next;
        full_done_q  <= full_next;
        stat_seq_q   <= stat_seq_inc_q;
        mag_acc_q    <= '0;
        pow_acc_q    <= '0;
        full_acc_q   <= '0;
        window_pos_q <= '0;
      end else if (stat_valid_c_q) begin
        mag_acc_q    <= mag_next;
        pow_acc_q    <= pow_next;
        full_acc_q   <= full_next;
        window_pos_q <= window_pos_q + WINDOW_W'(1);
      end

      if (snapshot_i) begin
        mag_read_q  <= mag_done_q;
        pow_read_q  <= pow_done_q;
        full_read_q <= full_done_q;
      end
    end
  end

  assign seq_o  = stat_seq_q;
  assign mag_o  = mag_read_q;
  assign pow_o  = pow_read_q;
  assign full_o = full_read_q;

  `CSH_ASSERT(WindowPositionInRange, window_pos_q <= window_m1_i, clk_i, rst_ni)
  `CSH_ASSERT(OneSampleInTwoCycles, stat_valid_c_q |=> !stat_valid_c_q, clk_i, rst_ni)
  `CSH_ASSERT(PowHighReady,
              stat_valid_c_q |-> pow_high_inc_q == pow_acc_q[POW_SUM_W-1:PowerW] + PowHighW'(1),
              clk_i, rst_ni)
  `CSH_ASSERT(SeqIncrementReady, window_end |-> stat_seq_inc_q == stat_seq_q + 32'd1, clk_i, rst_ni)

endmodule
