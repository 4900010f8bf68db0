`timescale 1ns / 1ps

module tb_acq_search;

  acq_search_bench #(
      .NumHyp   (32),
      .NumFft   (4),
      .Reference(1'b1)
  ) u_bench ();

endmodule
