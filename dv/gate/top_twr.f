+define+NB_TOWER
+define+NB_GATE
rtl/nb_pkg.sv
dv/model/nb_model.c
dv/model/nb_align.c
dv/model/nb_model_pkg.sv
+incdir+dv/top_twr
+incdir+dv/top
dv/top/nb_top_if.sv
dv/top/nb_tb_pkg.sv
dv/top/tb_top.sv
dv/gate/nb_gate_macros.sv
dv/gate/nb_gate_seq_cells.sv
--top-module tb_top
