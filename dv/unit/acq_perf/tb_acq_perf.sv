`timescale 1ns / 1ps

module tb_acq_perf;

  // the search time limit of the large build is the specification's
  acq_search_bench #(
      .NumHyp    (32),
      .NumFft    (4),
      .CycleLimit(2_000_000)
  ) u_bench ();

endmodule
