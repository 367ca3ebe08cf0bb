[tasks]
fold_8 fold
leaf_8 leaf
fold_4 fold
select_4 select
walk_4 walk
walk_8 walk

[options]
mode prove
multiclock on
select: depth 4
walk: depth 4

[engines]
fold: abc pdr
leaf: smtbmc bitwuzla
select: smtbmc bitwuzla
walk: smtbmc bitwuzla

[script]
fold_8: read_slang -D SYNTHESIS -D FV_TREE_FOLD -I rtl -G NumTrees=8 --top nb_tree_fv rtl/nb_pkg.sv rtl/nb_clk_gate.sv rtl/nb_fsel.sv rtl/nb_tree_bank.sv rtl/nb_tree_engine.sv rtl/nb_tree.sv nb_cells_fv.sv nb_tree_check.sv nb_tree_fv.sv
leaf_8: read_slang -D SYNTHESIS -D FV_TREE_LEAF -I rtl -G NumTrees=8 --top nb_tree_fv rtl/nb_pkg.sv rtl/nb_clk_gate.sv rtl/nb_fsel.sv rtl/nb_tree_bank.sv rtl/nb_tree_engine.sv rtl/nb_tree.sv nb_cells_fv.sv nb_tree_check.sv nb_tree_fv.sv
fold_4: read_slang -D SYNTHESIS -D FV_TREE_FOLD -I rtl -G NumTrees=4 --top nb_tree_fv rtl/nb_pkg.sv rtl/nb_clk_gate.sv rtl/nb_fsel.sv rtl/nb_tree_bank.sv rtl/nb_tree_engine.sv rtl/nb_tree.sv nb_cells_fv.sv nb_tree_check.sv nb_tree_fv.sv
select_4: read_slang -D SYNTHESIS -D FV_TREE_SELECT -I rtl -G NumTrees=4 --top nb_tree_fv rtl/nb_pkg.sv rtl/nb_clk_gate.sv rtl/nb_fsel.sv rtl/nb_tree_bank.sv rtl/nb_tree_engine.sv rtl/nb_tree.sv nb_formal_pkg.sv nb_cells_fv.sv nb_tree_check.sv nb_tree_fv.sv
walk_4: read_slang -D SYNTHESIS -D FV_TREE_WALK -I rtl -G NumTrees=4 --top nb_tree_fv rtl/nb_pkg.sv rtl/nb_clk_gate.sv rtl/nb_fsel.sv rtl/nb_tree_bank.sv rtl/nb_tree_engine.sv rtl/nb_tree.sv nb_formal_pkg.sv nb_cells_fv.sv nb_tree_check.sv nb_tree_fv.sv
walk_8: read_slang -D SYNTHESIS -D FV_TREE_WALK -I rtl -G NumTrees=8 --top nb_tree_fv rtl/nb_pkg.sv rtl/nb_clk_gate.sv rtl/nb_fsel.sv rtl/nb_tree_bank.sv rtl/nb_tree_engine.sv rtl/nb_tree.sv nb_formal_pkg.sv nb_cells_fv.sv nb_tree_check.sv nb_tree_fv.sv
leaf: cutpoint w:*go_left_q
select: cutpoint w:*.low_q w:*.high_q
prep -flatten -top nb_tree_fv

[files]
rtl ../rtl
nb_cells_fv.sv
nb_formal_pkg.sv
nb_tree_check.sv
nb_tree_fv.sv
