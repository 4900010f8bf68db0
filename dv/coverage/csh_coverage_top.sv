// top of a coverage run, with the testbench named by CSH_COVERAGE_TB inside it under an instance
// of its own name, so hierarchical names that start with the testbench still resolve
module csh_coverage_top;
  `CSH_COVERAGE_TB `CSH_COVERAGE_TB ();

  // Assertions are off in time step 0. Verilator starts every variable at a random value, and the
  // first clock edge is sampled before any reset, testbench or synchronized, has taken effect.
  initial begin
    $assertoff;
    #1ps;
    $asserton;
  end
endmodule
