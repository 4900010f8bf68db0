`timescale 1ns / 1ps

// the lane at the code period bound of the design, with the period scenario alone
module tb_corr_lane_period;

  tb_corr_lane #(
      .MinPeriod     (csh_corr_lane_pkg::MIN_CODE_PERIOD),
      .PeriodScenario(1'b1)
  ) u_tb ();

endmodule
