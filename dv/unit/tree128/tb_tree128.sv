module tb_tree128;

  tb_tree #(.NumTrees(128)) u_bench ();

endmodule
