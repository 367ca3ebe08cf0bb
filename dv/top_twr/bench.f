+define+NB_TOWER
-f rtl/nb_twr.f
dv/model/nb_model.c
dv/model/nb_align.c
dv/model/nb_model_pkg.sv
+incdir+dv/top
dv/top/nb_top_if.sv
dv/top/nb_tb_pkg.sv
dv/top/tb_top.sv
--top-module tb_top
