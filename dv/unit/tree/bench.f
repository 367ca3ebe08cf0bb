--top-module tb_tree
-GNumTrees=8
rtl/nb_pkg.sv
rtl/nb_clk_gate.sv
rtl/nb_fsel.sv
rtl/nb_tree_bank.sv
rtl/nb_tree_engine.sv
rtl/nb_tree.sv
dv/model/nb_model_pkg.sv
dv/model/nb_model.c
dv/unit/tree/tb_tree.sv
