--top-module tb_lnk
rtl/nb_pkg.sv
rtl/nb_ttc.sv
rtl/nb_lnk_frame.sv
rtl/nb_lnk_align.sv
rtl/nb_lnk.sv
dv/unit/lnk/tb_lnk_pkg.sv
dv/unit/lnk/tb_lnk.sv
