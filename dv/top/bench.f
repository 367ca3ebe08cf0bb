-f rtl/nb_obj.f
dv/model/nb_model.c
dv/model/nb_align.c
dv/model/nb_model_pkg.sv
dv/top/nb_top_if.sv
dv/top/nb_tb_pkg.sv
dv/top/tb_top.sv
--top-module tb_top
