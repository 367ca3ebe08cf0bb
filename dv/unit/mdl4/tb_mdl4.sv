module tb_mdl4;

  // the smallest model, with the epoch hold of the tower build
  tb_mdl #(
      .NumTrees       (4),
      .EpochHoldCycles(13)
  ) u_bench ();

endmodule
