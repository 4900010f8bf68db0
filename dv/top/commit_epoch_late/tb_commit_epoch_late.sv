module tb_commit_epoch_late;
  // handshakes 16 to 7 cycles before the pass, each applying at the next epoch
  tb_commit_epoch_sweep #(
    .FirstPosition (18),
    .Positions     (10)
  ) u_sweep ();
endmodule
