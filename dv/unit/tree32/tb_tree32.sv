module tb_tree32;

  tb_tree #(.NumTrees(32)) u_bench ();

endmodule
