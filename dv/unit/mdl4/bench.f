--top-module tb_mdl4
rtl/nb_pkg.sv
rtl/nb_ram_sp.sv
rtl/nb_mdl.sv
dv/unit/mdl/tb_mdl.sv
dv/unit/mdl4/tb_mdl4.sv
