module tb_mit_write_faults;
  tb_mit_write_cases #(
    .Faults (1'b1)
  ) u_cases ();
endmodule
