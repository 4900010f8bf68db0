`include "csh_assert.svh"

module csh_acq_fft
  import csh_acq_pkg::*;
  import csh_acq_core_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic signed [    ACQ_FFT_W-1:0] re_i,
    input  logic signed [    ACQ_FFT_W-1:0] im_i,
    input  logic        [ACQ_FFT_POS_W-1:0] pos_i,
    input  logic                            start_i,
    output logic        [    ACQ_MAG_W-1:0] power_o,
    output logic        [ACQ_FFT_POS_W-1:0] pos_o,
    output logic                            start_o
);

  localparam int unsigned Stages = $clog2(ACQ_FFT_N);

  logic signed [ACQ_FFT_W-1:0] re[Stages+1];
  logic signed [ACQ_FFT_W-1:0] im[Stages+1];
  logic [ACQ_FFT_POS_W-1:0] pos[Stages+1];
  logic start[Stages+1];

  assign re[0] = re_i;
  assign im[0] = im_i;
  assign pos[0] = pos_i;
  assign start[0] = start_i;

  // radix-2 stages, widest span first
  for (genvar s = 0; s < Stages; s++) begin : g_stage
    csh_acq_fft_stage #(
        .Stage(s)
    ) u_stage (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .re_i   (re[s]),
        .im_i   (im[s]),
        .pos_i  (pos[s]),
        .start_i(start[s]),
        .re_o   (re[s+1]),
        .im_o   (im[s+1]),
        .pos_o  (pos[s+1]),
        .start_o(start[s+1])
    );
  end

  // power of each bin
  csh_acq_fft_power u_power (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .re_i   (re[Stages]),
      .im_i   (im[Stages]),
      .pos_i  (pos[Stages]),
      .start_i(start[Stages]),
      .power_o(power_o),
      .pos_o  (pos_o),
      .start_o(start_o)
  );

endmodule
