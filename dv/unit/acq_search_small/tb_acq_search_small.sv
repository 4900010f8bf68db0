`timescale 1ns / 1ps

module tb_acq_search_small;

  acq_search_bench #(
      .NumHyp   (8),
      .NumFft   (1),
      .Reference(1'b1)
  ) u_bench ();

endmodule
