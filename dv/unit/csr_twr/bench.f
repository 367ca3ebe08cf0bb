--top-module tb_csr
-GBuildSel=1
rtl/nb_pkg.sv
rtl/nb_ram_sp.sv
rtl/nb_mdl.sv
rtl/nb_csr_model.sv
rtl/nb_csr.sv
dv/unit/csr/tb_csr.sv
