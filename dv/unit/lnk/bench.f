--top-module tb_lnk
rtl/nb_pkg.sv
rtl/nb_ttc.sv
rtl/nb_lnk_frame.sv
rtl/nb_lnk_align.sv
rtl/nb_lnk.sv
dv/model/nb_model.c
dv/model/nb_align.c
dv/model/nb_model_pkg.sv
dv/unit/lnk/tb_lnk_pkg.sv
dv/unit/lnk/tb_lnk.sv
