module tb_mit_write_timing;
  tb_mit_write_cases #(
    .Faults (1'b0)
  ) u_cases ();
endmodule
