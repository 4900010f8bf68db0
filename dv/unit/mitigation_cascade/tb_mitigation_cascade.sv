`timescale 1ns / 1ps

// the mitigation bench, run on the cascade stimulus
module tb_mitigation_cascade;

  tb_mitigation bench ();

endmodule
