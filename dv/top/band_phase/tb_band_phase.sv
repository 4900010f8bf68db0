module tb_band_phase;
  tb_band_drift #(
    .Scenario (1)
  ) u_tb ();
endmodule
