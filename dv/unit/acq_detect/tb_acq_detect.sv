`timescale 1ns / 1ps

module tb_acq_detect;

  acq_search_bench #(
      .NumHyp(32),
      .NumFft(4),
      .Detect(1'b1)
  ) u_bench ();

endmodule
