module tb_commit_epoch;
  // handshakes 34 to 17 cycles before the pass, across the last one that applies at the epoch
  tb_commit_epoch_sweep #(
    .FirstPosition (0),
    .Positions     (18)
  ) u_sweep ();
endmodule
