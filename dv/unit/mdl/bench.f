--top-module tb_mdl
-GNumTrees=128
rtl/nb_pkg.sv
rtl/nb_ram_sp.sv
rtl/nb_mdl.sv
dv/unit/mdl/tb_mdl.sv
